import math
import random

from gen_cases import SETTLE, Case, bind, near_sources, same_set_ids, unsub_filler
from gen_slide_cases import Orders, SlideCase, fill
from host import (BCMD_DONE, BOUND, CTRL, GUARD, GUARD_CNT, IRQ_ENABLE, IRQ_STATUS, PRM_C, PRM_INV, PRM_LNK,
                  PRM_STATE, PRM_STRIKE, PRM_WHI, PRM_WLO, PRM_WRITE, SCMD_DONE, SLIDE_CNT, SLIDE_STATUS, STALE,
                  STATUS, book_cnt, book_state, encode, feed_cnt)
from qlb_model import (ADD, ASK, BID, BLOCK_STRIKES, BOOK_FULL, CLEAR, DELETE, EXECUTE, MODIFY, NUM_BOOKS, NUM_FEEDS,
                       NUM_STRIKES, NUM_TICKS)

VERSION = 0x03C
STAGING = {0x040: 0xFFFFFFFF, 0x044: 0xFFFFFFFF, 0x048: 0xFFFFFFFF, 0x04C: 0xFFFFFFFF, 0x050: 0x1FFF,
           0x060: 0xFFFFFFFF, 0x064: 0xFFFFFFFF, 0x068: 0xFFF, 0x06C: 0xFFFF,
           0x080: 0x10FFF, 0x084: 0xFFFFFFFF, 0x088: 0x3F03FFFF, 0x08C: 0xFFFFFFFF, 0x090: 0xFFFFFFFF,
           0x094: 0xFFFFFFFF}
WRITE_ONLY = [CTRL, 0x054, 0x070, PRM_WRITE]
READ_WRITE = [IRQ_STATUS, IRQ_ENABLE, GUARD] + list(STAGING)


# REGISTER MAP

def read_only():
    words = [0x000, 0x004, 0x008, STATUS, STALE, BOUND, BCMD_DONE, SCMD_DONE, SLIDE_STATUS, SLIDE_CNT, GUARD_CNT,
             VERSION, PRM_STATE]
    words += [book_state(book) for book in range(NUM_BOOKS)]
    words += [feed_cnt(feed, code) for feed in range(NUM_FEEDS) for code in range(4)]
    words += [book_cnt(book, code) for book in range(NUM_BOOKS) for code in range(5)]
    return words


def mapped():
    return set(read_only()) | set(WRITE_ONLY) | set(READ_WRITE)


def unmapped(low, high):
    words = mapped()
    return [addr for addr in range(low, high, 4) if addr not in words]


def holes():
    """Every unmapped word of the map, and the first page again at each address bit above it."""
    words = unmapped(0x000, 0x600) + [0x600, 0x604, 0x7FC, 0x800, 0xFFC]
    for bit in (0x1000, 0x2000, 0x4000, 0x8000):
        words += [bit | addr for addr in range(0x000, 0x100, 4)]
    return words


# SLIDE_STATUS is compared in its in-progress bits only, because the model follows
# neither the walk nor the book being built.
def read_map(case):
    for addr in read_only():
        case.read(addr, 0xFFFF if addr == SLIDE_STATUS else 0xFFFFFFFF)
    for addr in READ_WRITE:
        case.read(addr)
    case.read(CTRL)


def stage_patterns(case, salt):
    for n, (addr, mask) in enumerate(sorted(STAGING.items())):
        case.write(addr, (0x9E3779B9 * (n + salt) ^ 0x5A5A5A5A) & mask)


def case_release_register_map():
    case = SlideCase('release_register_map')
    rng = random.Random(0x3C)
    a, b = 0x3C0, 0x3C1

    case.note('VERSION and the words around it, from reset')
    case.read(VERSION)
    for addr in [0x038] + unmapped(0x000, 0x100) + [0x07C, 0x0BC, 0x13C, 0x23C, 0x43C, 0x83C]:
        case.read(addr)
    for bit in (0x1000, 0x2000, 0x4000, 0x8000):
        case.read(bit | VERSION)
    for data in (0xFFFFFFFF, 0, 0x00020001):
        case.write(VERSION, data)
        case.read(VERSION)
    case.read(0x000)

    case.note('state in every register')
    base = 8192
    bind(case, [(0, 0, a, base), (1, 1, b, 0)])
    orders = Orders(case, rng, 0, a, 0, 0x100)
    fill(orders, BID, base + 1000, base + 1100, 20)
    fill(orders, ASK, base + 1110, base + 1200, 20)
    case.add(b, BID, 1, 500, 5, feed=1)
    case.add(b, ASK, 2, 510, 5, feed=1)
    case.quiet()
    for k in (32, 33):
        source = (2.0 * (base + 1105), 0.3, 0.25, 0.01)
        case.host.stage(k, 0, source)
        case.host.stage(k, 1, (source[0], 0.45, 0.25, 0.01))
    case.host.add_block(0, 0, 2, 0x0003, case.next_tag(), seq=case.next_seq[0])
    case.host.bank_swap(0, 0, case.next_tag(), seq=case.next_seq[0] + 1)
    unsub_filler(case, 0)()
    unsub_filler(case, 0)()
    case.idle(SETTLE)
    case.slide(0, 0, 64)
    orders.add(BID, base + 1050)
    case.wait_slide(0)
    case.quiet()
    case.host.stale_clear(0, 1, case.next_tag(), seq=case.next_seq[0])
    case.delete(a, 0xBAD)
    case.ev(ADD, BID, b, 3, 505, 5, feed=1, seq=case.next_seq[1] + 4)
    case.ev(ADD, BID, b, 4, 505, 5, feed=1, seq=case.next_seq[1] - 2)
    unsub_filler(case, 2)()
    case.quiet()
    case.write(IRQ_ENABLE, 0x1A5)
    case.write(GUARD, 0x2B)
    stage_patterns(case, 1)
    case.write(PRM_STRIKE, 33)
    read_map(case)

    case.note('writes to read-only registers')
    for addr in read_only():
        for data in (0xFFFFFFFF, 0):
            case.write(addr, data)
            case.read(addr, 0xFFFF if addr == SLIDE_STATUS else 0xFFFFFFFF)

    # A write that reaches CTRL, IRQ_STATUS, a staging register or a push through a missing
    # address bit shows in the registers read below, or in the next events.
    case.note('writes to unmapped words, then every register again')
    words = holes()
    for addr in words:
        case.write(addr, 0xFFFFFFFF)
    for addr in words:
        case.read(addr)
    read_map(case)
    case.ev(ADD, BID, a, 0x200, base + 1001, 3, seq=case.next_seq[0] + 3)
    case.add(b, ASK, 5, 511, 5, feed=1)
    case.quiet()
    read_map(case)

    case.note('IRQ_STATUS and COUNTER_CLEAR')
    for bits in (0x100, 0x0F0, 0x001, 0x1FF):
        case.write(IRQ_STATUS, bits)
        case.read(IRQ_STATUS)
    case.write(CTRL, 0x100)
    read_map(case)
    return case


# EVERY BOOK INDEX

def case_release_books():
    case = Case('release_books')
    rng = random.Random(1616)
    books = [(book % NUM_FEEDS, book, 0x16000 + 0x100 * book, 64 * 37 * book) for book in range(NUM_BOOKS)]
    instr = {book: i for _, book, i, _ in books}
    feed_of = {book: feed for feed, book, _, _ in books}
    base_of = {book: base for _, book, _, base in books}
    bind(case, books)
    for feed, book, i, base in books:
        case.add(i, BID, 1, base + 1000, 10 + book, feed=feed)
        case.add(i, ASK, 2, base + 1010, 20 + book, feed=feed)
    case.quiet()

    case.note('book b takes b bank swaps')
    for swap_round in range(1, NUM_BOOKS):
        for feed in range(NUM_FEEDS):
            for book in range(feed, NUM_BOOKS, NUM_FEEDS):
                if book >= swap_round:
                    case.host.bank_swap(feed, book, case.next_tag(), seq=case.next_seq[feed])
        for feed in range(NUM_FEEDS):
            for _ in range(4):
                unsub_filler(case, feed)()
        case.idle(120)
    case.quiet()

    case.note('strikes owned by books 9 and 15')
    for k, book in ((2048, 9), (2049, 9), (4080, 15), (4095, 15)):
        mid = 2 * base_of[book] + 2010
        case.host.stage(k, 0, (mid * 1.01, 0.3, 0.5, 0.01))
        case.host.stage(k, 1, (mid * 0.99, 0.3, 0.5, 0.01))
    case.host.add_block(1, 9, 128, 0x0003, case.next_tag(), seq=case.next_seq[1])
    case.host.add_block(3, 15, 255, 0x8001, case.next_tag(), seq=case.next_seq[3])
    unsub_filler(case, 1)()
    unsub_filler(case, 3)()
    case.idle(SETTLE)

    case.note('a different count of each error on every book')
    for feed, book, i, base in books:
        for n in range(book % 4):
            case.delete(i, 0xDEAD0000 + n, feed=feed)
        for _ in range(book // 4):
            case.add(i, BID, 1, base + 999, 1, feed=feed)
        for n in range(book % 3):
            case.add(i, BID, 0x50 + n, base + 998, 0, feed=feed)
    # IDs 1 and 2 of all 16 books share two set pairs, so 16 CAM entries are taken already.
    for book, count in ((15, 26), (14, 9)):
        for order_id in same_set_ids(count, 0x0123456789ABCDEF + book):
            case.add(instr[book], BID, order_id, base_of[book] + 900, 1, feed=feed_of[book])
    case.quiet()
    assert [case.model.book_cnt[book][BOOK_FULL] for book in (13, 14, 15)] == [0, 1, 2], case.model.book_cnt[13:]
    rejects = {book: (book + 1) % 3 for book in range(NUM_BOOKS)}
    while any(rejects.values()):
        for feed in range(NUM_FEEDS):
            pushed = 0
            for book in range(NUM_BOOKS):
                if rejects[book] and feed_of[book] != feed and pushed < 4:
                    case.host.stale_clear(feed, book, case.next_tag(), seq=case.next_seq[feed] + pushed)
                    rejects[book] -= 1
                    pushed += 1
            for _ in range(pushed):
                unsub_filler(case, feed)()
        case.quiet()

    case.note('gap on feed 2, stale clears of books 7 and 12, old and bad-type sequences')
    case.ev(ADD, BID, instr[2], 0x60, base_of[2] + 997, 1, feed=2, seq=case.next_seq[2] + 7)
    case.host.stale_clear(3, 7, case.next_tag(), seq=case.next_seq[3])
    case.host.stale_clear(0, 12, case.next_tag(), seq=case.next_seq[0])
    unsub_filler(case, 3)()
    unsub_filler(case, 0)()
    for feed in range(NUM_FEEDS):
        last = case.next_seq[feed] - 1
        for n in range(feed):
            case.ev(ADD, BID, 0xDEAD, 1, 1, 1, feed=feed, seq=last - n)
        for n in range(NUM_FEEDS - 1 - feed):
            case.ev(5 + n % 3, BID, 0xDEAD, 1, 1, 1, feed=feed)
    case.quiet()

    case.note('every book and feed register')
    read_all_books(case)
    case.write(PRM_STRIKE, 4095)
    case.read(PRM_STATE)
    case.write(PRM_STRIKE, 2049 | 1 << 16)
    case.read(PRM_STATE)
    case.write(CTRL, 0x100)
    read_all_books(case)

    case.note('books 1, 6, 11 removed')
    for book in (1, 6, 11):
        case.host.remove_instrument(feed_of[book], book, case.next_tag(), seq=case.next_seq[feed_of[book]])
        unsub_filler(case, feed_of[book])()
    case.quiet()
    case.read(BOUND)
    case.read(STALE)
    for book in range(NUM_BOOKS):
        case.read(book_state(book), 0x600 if book in (1, 6, 11) else 0xFFFFFFFF)
    return case


def read_all_books(case):
    for book in range(NUM_BOOKS):
        case.read(book_state(book))
        for word in range(8):
            case.read(book_cnt(book, word))
    for feed in range(NUM_FEEDS):
        for code in range(4):
            case.read(feed_cnt(feed, code))
    case.read(STALE)
    case.read(BOUND)
    case.read(IRQ_STATUS)


# RESET VALUES

class ResetSlideCase(SlideCase):
    """A slide case that can reset the block while a slide is being built."""

    def reset(self, cycles=5):
        for slide in self.running:
            self.history(slide)
        self.running = []
        self.holding.clear()
        self.held.clear()
        super().reset(cycles)


def case_release_reset_values():
    case = ResetSlideCase('release_reset_values')
    rng = random.Random(0x5E7)
    base = 8192
    a, b, c = 0x5E0, 0x5E1, 0x5E2
    bind(case, [(0, 0, a, base), (1, 1, b, 0), (2, 2, c, 4096)])
    orders = Orders(case, rng, 0, a, 0, 0x100)
    fill(orders, BID, base + 1000, base + 2000, 200)
    fill(orders, ASK, base + 2010, base + 3000, 200)
    fill(orders, ASK, base + NUM_TICKS, base + NUM_TICKS + 600, 300)
    other = Orders(case, rng, 1, b, 1, 0x100)
    fill(other, BID, 900, 1000, 30)
    fill(other, ASK, 1001, 1100, 30)
    case.add(c, BID, 1, 5000, 5, feed=2)
    case.add(c, ASK, 2, 5010, 5, feed=2)
    case.quiet()
    chain_sources = near_sources(rng, range(16, 32), 2 * 1000)
    for k, source in chain_sources.items():
        case.host.stage(k, 0, source)
        case.host.stage(k, 1, source)
    case.host.add_block(1, 1, 1, 0xFFFF, case.next_tag(), seq=case.next_seq[1])
    unsub_filler(case, 1)()
    case.idle(SETTLE)

    case.note('errors, commands waiting on feed 3 and non-reset register values')
    case.delete(a, 0xBAD)
    case.ev(ADD, BID, c, 3, 4990, 5, feed=2, seq=case.next_seq[2] + 9)
    unsub_filler(case, 0)()
    for n in range(4):
        case.host.stale_clear(3, 3, case.next_tag(), seq=1000 + n)
    for n in range(8):
        case.host.bank_swap(3, 3, case.next_tag(), seq=1000 + n)
    case.write(IRQ_ENABLE, 0x1FF)
    case.write(GUARD, 0x40)
    case.write(PRM_STRIKE, 16)
    case.quiet()
    case.read(STATUS)
    case.read(PRM_STATE)
    stage_patterns(case, 7)

    case.note('reset while book 0 is sliding and both books trade')
    case.slide(0, 0, 1024)
    mixes = [(orders, BID, base + 1000, base + 2000), (orders, ASK, base + 2010, base + 3000),
             (other, BID, 900, 1000), (other, ASK, 1001, 1100)]
    for _ in range(120):
        book, side, low, high = rng.choice(mixes)
        order_id, entry = book.pick(lambda e: e[3] == side)
        if order_id is None or rng.random() < 0.3:
            book.add(side, rng.randrange(low, high))
        else:
            book.modify(order_id, rng.randrange(low, high))
    case.reset(5)

    case.note('every register after reset')
    read_map(case)
    case.read(SLIDE_STATUS, 0x1FFFF)
    case.write(PRM_STRIKE, 16)
    case.read(PRM_STATE)
    for addr in (0x058, 0x0A0, 0x140, 0x240, 0x414):
        case.read(addr)

    case.note('new baselines below the old sequences, waiting commands gone')
    for feed in range(NUM_FEEDS):
        case.next_seq[feed] = 1000 if feed == 3 else 1
    for _ in range(12):
        unsub_filler(case, 3)()
    bind(case, [(0, 0, a, base), (1, 1, b, 0)])
    unsub_filler(case, 0)()
    case.add(b, BID, 0x100, 950, 4, feed=1)
    case.add(a, BID, 0x100, base + 1500, 4)
    case.add(a, ASK, 0x101, base + 2500, 4)
    case.delete(a, 0x102)
    case.quiet()
    read_map(case)

    case.note('a slide after the reset runs to its end')
    case.slide(0, 0, 1024)
    case.add(a, BID, 0x103, base + 1501, 4)
    case.wait_slide(0)
    case.quiet()
    case.read(SLIDE_CNT)
    case.read(SLIDE_STATUS, 0x1FFFF)
    case.read(IRQ_STATUS)
    return case


# FIELD WIDTHS AND UNUSED FIELDS

def case_release_fields():
    case = Case('release_fields')
    case.next_seq = [(1 << 32) - 3, (1 << 40) - 3, 1, (1 << 63) - 256]
    low, top = 0, (1 << 32) - NUM_TICKS
    bind(case, [(0, 0, 0x00000001, low), (0, 1, 0x80000001, top), (0, 2, 0x00010001, 64),
                (1, 3, 0x00000001, 4096), (3, 4, 0xFFFFFFFF, 8192)])
    for feed in (0, 0, 0, 1, 3):
        unsub_filler(case, feed)()
    for feed in (0, 0, 1):
        unsub_filler(case, feed)()
    case.quiet()

    case.note('order IDs at both ends and apart in bit 63 only, quantities near 2^32')
    big = 0xFFFFFFFF
    case.add(0x00000001, BID, 0, 0, big)
    case.add(0x00000001, BID, (1 << 64) - 1, 0, big)
    case.add(0x00000001, BID, 1 << 63, 100, 5)
    case.add(0x00000001, BID, (1 << 63) - 1, 101, 7)
    case.ev(DELETE, ASK, 0x00000001, (1 << 64) - 1, 12345, 999)
    case.ev(MODIFY, ASK, 0x00000001, (1 << 63) - 1, 102, 8)
    for n in range(18):
        case.add(0x00000001, BID, 0x1000 + n, 50, big)
    case.ev(MODIFY, ASK, 0x00000001, 0x1000, 50, 1)
    case.ev(EXECUTE, ASK, 0x00000001, 0x1001, 7777, big - 1)
    case.ev(EXECUTE, BID, 0x00000001, 0x1002, 0, big)
    case.ev(EXECUTE, ASK, 0x00000001, 0x1001, 1, big)
    case.add(0x00000001, ASK, 5, NUM_TICKS - 1, big)
    case.add(0x00000001, ASK, 6, NUM_TICKS, 3)
    case.ev(MODIFY, BID, 0x00000001, 6, NUM_TICKS - 2, big)
    case.add(0x80000001, BID, 1, top + NUM_TICKS - 2, big)
    case.add(0x80000001, ASK, 2, top + NUM_TICKS - 1, big)
    case.ev(MODIFY, BID, 0x80000001, 1, top + NUM_TICKS - 1, big)

    case.note('instruments apart in high bits, one instrument on two feeds')
    case.add(0x00010001, BID, 1, 100, 9)
    case.add(0x00010001, ASK, 2, 110, 9)
    case.add(0x40000001, BID, 1, 100, 9)
    case.add(0x00000000, BID, 1, 100, 9)
    case.add(0x00000001, BID, 2, 60, 4, feed=1)
    case.add(0x00000001, BID, 3, 4200, 4, feed=1)
    case.add(0x00000001, ASK, 4, 4210, 4, feed=1)
    case.add(0x00000001, BID, 5, 4201, 4, feed=2)
    case.add(0xFFFFFFFF, BID, 1, 8200, 4, feed=3)
    case.add(0x7FFFFFFF, BID, 2, 8200, 4, feed=3)
    case.quiet()
    case.host.add_instrument(0, 6, 0x80000001, 0, case.next_tag(), seq=case.next_seq[0])
    case.host.add_instrument(2, 6, 0x80000001, 0, case.next_tag(), seq=case.next_seq[2])
    unsub_filler(case, 0)()
    unsub_filler(case, 2)()
    case.add(0x80000001, BID, 7, 300, 2, feed=2)
    case.add(0x80000001, BID, 8, top + 100, 2)

    case.note('sequences: a gap equal in the low word, an old one above it in the low word')
    expected = case.next_seq[0]
    case.ev(ADD, BID, 0x00000001, 0x2000, 40, 1, seq=expected + (1 << 32))
    case.ev(ADD, BID, 0x00000001, 0x2001, 41, 1, seq=expected + 1)
    case.ev(ADD, BID, 0x00000001, 0x2002, 42, 1, seq=expected + 2 - (1 << 32) + 5)
    case.add(0x00000001, BID, 0x2003, 43, 1)

    case.note('feed 1 past 2^40, commands named past it')
    sequence_steps(case, 1, 3, 0x00000001, 4150, 1 << 40)
    case.note('feed 3 below 2^63, an instrument added in the slot of a gap')
    gap_bind(case, 3, 5, 0xFFFFFFFE, 12288, 0xFFFFFFFF)

    case.note('clear-book with every field set')
    case.ev(CLEAR, ASK, 0x00000001, 0x1234, 777, 888)
    case.add(0x00000001, BID, 0, 0, 1)
    case.quiet()
    read_registers(case, range(7), range(NUM_FEEDS))
    return case


def sequence_steps(case, feed, book, instr, price, edge):
    """An old sequence below the edge, a gap, and two stale clears named above it, the first taken
    by a gapped event and the second by an exact one."""
    expected = case.next_seq[feed]
    assert edge < expected <= edge + 11
    case.ev(ADD, BID, instr, 0x10, price, 1, feed=feed, seq=expected - 12)
    case.ev(ADD, BID, instr, 0x11, price + 1, 1, feed=feed, seq=expected + 5)
    named = case.next_seq[feed] + 20
    case.host.stale_clear(feed, book, case.next_tag(), seq=named)
    case.host.stale_clear(feed, book, case.next_tag(), seq=named + 6)
    case.add(instr, BID, 0x12, price + 2, 1, feed=feed)
    case.ev(ADD, BID, instr, 0x13, price + 3, 1, feed=feed, seq=named + 5)
    case.ev(ADD, BID, instr, 0x14, price + 4, 1, feed=feed, seq=named + 6)
    case.add(instr, BID, 0x15, price + 5, 1, feed=feed)


def gap_bind(case, feed, book, instr, base, other):
    """An add instrument named in the middle of a gap, so the book is bound in the gapped slot and
    made stale by it."""
    named = case.next_seq[feed] + 10
    case.host.add_instrument(feed, book, instr, base, case.next_tag(), seq=named)
    case.add(other, ASK, 3, 8300, 4, feed=feed)
    case.ev(ADD, BID, instr, 1, base + 712, 4, feed=feed, seq=named + 2)
    case.add(instr, ASK, 2, base + 722, 4, feed=feed)


# The testbench reads these sequences with $sscanf %d, which Verilator saturates at 2^63 - 1.
def case_release_sequence_top():
    case = Case('release_sequence_top')
    case.next_seq = [(1 << 63) - 3, (1 << 64) - 256, 1, 1]
    bind(case, [(0, 0, 0x00000001, 4096), (1, 1, 0xFFFFFFFF, 8192)])
    unsub_filler(case, 0)()
    unsub_filler(case, 1)()
    case.add(0x00000001, BID, 1, 4200, 4)
    case.add(0x00000001, ASK, 2, 4210, 4)
    case.add(0x00000001, BID, 3, 4201, 4)
    case.add(0x00000001, BID, 4, 4202, 4)
    case.add(0xFFFFFFFF, BID, 1, 8200, 4, feed=1)
    case.quiet()

    case.note('feed 0 past 2^63, commands named past it')
    sequence_steps(case, 0, 0, 0x00000001, 4150, 1 << 63)
    case.note('feed 1 near 2^64, an instrument added in the slot of a gap')
    gap_bind(case, 1, 2, 0xFFFFFFFE, 12288, 0xFFFFFFFF)
    case.quiet()
    read_registers(case, range(3), range(2))
    return case


def read_registers(case, books, feeds):
    for book in books:
        case.read(book_state(book))
        for code in range(5):
            case.read(book_cnt(book, code))
    for feed in feeds:
        for code in range(4):
            case.read(feed_cnt(feed, code))
    case.read(STALE)
    case.read(BOUND)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    case.read(IRQ_STATUS)


# BAD TYPE CODES

def case_release_bad_type():
    case = Case('release_bad_type')
    rng = random.Random(567)
    a = 0xBAD0
    bind(case, [(0, 0, a, 8192)])
    case.add(a, BID, 1, 9995, 10)
    case.add(a, ASK, 2, 10005, 10)
    case.quiet()
    sources = near_sources(rng, range(64, 68), 20000)
    for k, (strike, sigma, expiry, rate) in sources.items():
        case.host.stage(k, 0, (strike, sigma, expiry, rate))
        case.host.stage(k, 1, (strike, sigma * 1.4, expiry, rate))
    case.host.add_block(0, 0, 4, 0x000F, case.next_tag(), seq=case.next_seq[0])
    unsub_filler(case, 0)()
    case.idle(SETTLE)
    case.write(IRQ_STATUS, 0x1FF)
    case.write(IRQ_ENABLE, 0x1FF)

    case.note('codes 5 to 7 on an unbound instrument count BAD_TYPE only')
    for code in (5, 6, 7):
        case.ev(code, BID, 0xDEAD, 0x77, 9999, 5)
    case.quiet()
    case.read(IRQ_STATUS)
    case.read(feed_cnt(0, 2))
    case.read(feed_cnt(0, 3))

    case.note('codes 5 to 7 on the bound instrument change nothing')
    for code in (5, 6, 7):
        case.ev(code, BID, a, 0x100 + code, 9999, 5)
        case.ev(code, ASK, a, 2, 10001, 5)
    case.delete(a, 0x105)
    case.quiet()
    read_registers(case, [0], [0])

    case.note('a bad type carries a book command and a sched command')
    case.host.stale_clear(0, 0, case.next_tag(), seq=case.next_seq[0])
    case.ev(6, BID, a, 0x200, 9999, 5)
    case.quiet()
    case.host.bank_swap(0, 0, case.next_tag(), seq=case.next_seq[0])
    case.ev(7, BID, a, 0x201, 9999, 5)
    case.idle(SETTLE)
    case.modify(a, 1, 9996, 10)
    case.idle(SETTLE)
    read_registers(case, [0], [0])

    case.note('a gapped bad type, an old one, and one that sets the baseline after RESYNC')
    case.ev(5, BID, a, 0x300, 9999, 5, seq=case.next_seq[0] + 4)
    case.add(a, BID, 0x301, 9990, 5)
    last = case.next_seq[0] - 1
    case.ev(7, BID, a, 0x302, 9999, 5, seq=last)
    case.ev(6, BID, a, 0x303, 9999, 5, seq=last - 2)
    case.quiet()
    case.write(CTRL, 0x1)
    case.ev(5, BID, a, 0x304, 9999, 5, seq=case.next_seq[0] + 1000)
    case.add(a, BID, 0x305, 9991, 5)
    case.quiet()
    read_registers(case, [0], [0])
    return case


# INPUT BURSTS

def case_release_bursts():
    case = Case('release_bursts')
    rng = random.Random(1616)
    books = [(0, 0, 0xB50, 8192), (1, 1, 0xB51, 0)]
    bind(case, books)
    traffic = []
    for feed, book, instr, base in books:
        centre = base + 2048
        for n in range(12):
            side = n & 1
            case.add(instr, side, 0x10 + n, centre - 1 - n if side == BID else centre + 1 + n, 10, feed=feed)
        traffic.append((feed, instr, centre))
    case.quiet()
    sources = near_sources(rng, range(0, 32), 2 * (8192 + 2048))
    for k, source in sources.items():
        case.host.stage(k, 0, source)
        case.host.stage(k, 1, source)
    case.host.add_block(0, 0, 0, 0xFFFF, case.next_tag(), seq=case.next_seq[0])
    case.host.add_block(0, 0, 1, 0xFFFF, case.next_tag(), seq=case.next_seq[0])
    unsub_filler(case, 0)()
    unsub_filler(case, 0)()
    case.idle(SETTLE)

    # Each burst starts from an empty input FIFO, so 16 beats in 16 cycles never fill it.
    case.note('bursts of 16 back-to-back beats with o_ev_tready checked')
    case.rate_check(True)
    next_id = 0x1000
    for burst in range(40):
        for n in range(16):
            feed, instr, centre = traffic[rng.randrange(2)]
            book = case.model.books[feed]
            live = [k[1] for k in case.model.table.live if k[0] == feed]
            roll = rng.random()
            if roll < 0.4 or len(live) < 16:
                next_id += 1
                side = rng.randrange(2)
                depth = rng.randrange(0, 30)
                bid, ask = book.best(BID), book.best(ASK)
                price = (bid or centre) - depth if side == BID else (ask or centre) + depth
                case.add(instr, side, next_id, price, rng.randrange(1, 100), feed=feed, gap=0)
            elif roll < 0.7:
                order_id = rng.choice(live)
                entry = case.model.table.lookup(feed, order_id)
                case.modify(instr, order_id, entry[4] + rng.choice([-1, 0, 1]), rng.randrange(1, 100),
                            feed=feed, gap=0)
            elif roll < 0.85:
                case.delete(instr, rng.choice(live), feed=feed, gap=0)
            else:
                order_id = rng.choice(live)
                entry = case.model.table.lookup(feed, order_id)
                case.execute(instr, order_id, rng.randrange(1, entry[5] + 1), feed=feed, gap=0)
        case.idle(40)
    case.rate_check(False)
    case.quiet()
    read_registers(case, [0, 1], [0, 1])
    return case


# GENERATION WRAP

def case_release_generation_wrap():
    case = Case('release_generation_wrap')
    a = 0x6E0
    bind(case, [(0, 0, a, 8192)])
    case.add(a, BID, 1, 9995, 10)
    case.add(a, ASK, 2, 10005, 10)
    case.quiet()
    for k, strike in ((0, 19800.0), (1, 20300.0)):
        case.host.stage(k, 0, (strike, 0.2, 0.5, 0.01))
        case.host.stage(k, 1, (strike, 0.35, 0.5, 0.01))
    case.host.add_block(0, 0, 0, 0x0003, case.next_tag(), seq=case.next_seq[0])
    unsub_filler(case, 0)()
    case.idle(SETTLE)

    # Every swap flips both calls between the banks, so every stamp emits two deltas
    # that carry the new generation.
    case.note('260 bank swaps, the generation wraps after 255')
    for swap in range(1, 261):
        case.host.bank_swap(0, 0, case.next_tag(), seq=case.next_seq[0])
        unsub_filler(case, 0)()
        if swap in (1, 2, 127, 128, 254, 255, 256, 257, 260):
            case.idle(SETTLE)
            case.read(book_state(0))
            case.read(SCMD_DONE)
        else:
            case.idle(60)
    case.modify(a, 1, 9994, 10)
    case.idle(SETTLE)
    case.read(book_state(0))
    return case


# FULL STRIKE RANGE

def case_release_full_chain():
    case = Case('release_full_chain')
    a = 0xF00
    centre = 20000
    bind(case, [(0, 0, a, 8192)])
    unsub_filler(case, 0)()
    case.quiet()

    # Strikes share sigma, T and r, so only PRM_LNK changes from one to the next. The window
    # spans every ln S, which keeps every strike dirty.
    case.note('all 4,096 strikes, ln K spread over the chain')
    sigma, expiry, rate = 0.5 / 0.5 ** 0.5, 0.5, 0.01
    shared = encode(centre, sigma, expiry, rate)
    case.write(PRM_INV, shared[1] | shared[2] << 24)
    case.write(PRM_C, shared[3] & 0xFFFFFFFF)
    case.write(PRM_WLO, 0x80000000)
    case.write(PRM_WHI, 0x7FFFFFFF)
    for k in range(NUM_STRIKES):
        source = (centre * math.exp(0.9 * (k - 2047.5) / 2048), sigma, expiry, rate)
        prm = encode(*source)
        assert prm[1:] == shared[1:]
        case.write(PRM_STRIKE, k)
        case.write(PRM_LNK, prm[0] & 0xFFFFFFFF)
        case.model.staged_source = source
        assert case.write(PRM_WRITE, 3) == 0
    blocks = NUM_STRIKES // BLOCK_STRIKES
    for first in range(0, blocks, 8):
        seq = case.next_seq[0]
        for block in range(first, first + 8):
            case.host.add_block(0, 0, block, 0xFFFF, case.next_tag(), seq=seq)
        for _ in range(8):
            unsub_filler(case, 0)()
        case.idle(120)
    case.quiet()
    for k in (0, 2047, 2048, 4095):
        case.write(PRM_STRIKE, k)
        case.read(PRM_STATE)

    case.note('first mid computes every strike')
    case.add(a, BID, 1, centre // 2 - 10, 10)
    case.add(a, ASK, 2, centre // 2 + 10, 10)
    case.quiet()
    for ask in (centre // 2 + 200, centre // 2 + 10, centre // 2 + 100):
        case.note(f'ask to {ask}, last delta within {40 + NUM_STRIKES // 2} cycles')
        case.modify(a, 2, ask, 10, latency=(40, 40 + NUM_STRIKES // 2))
        emitted = case.pending[0]['emitted']
        assert len(emitted) == NUM_STRIKES, f'{case.name}: {NUM_STRIKES - len(emitted)} strikes do not change'
        case.quiet()

    case.note('mid changes 300 cycles into a refresh, then quiet for 2,500 cycles')
    case.modify(a, 1, centre // 2 - 400, 10)
    case.modify(a, 2, centre // 2 + 150, 10, gap=300)
    case.idle(2500)
    return case


RELEASE_CASES = [case_release_register_map, case_release_books, case_release_reset_values, case_release_fields,
                 case_release_sequence_top, case_release_bad_type, case_release_bursts,
                 case_release_generation_wrap, case_release_full_chain]
