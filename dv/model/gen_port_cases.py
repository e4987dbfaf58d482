import math
import random

from gen_cases import SETTLE, Case, bind, chain, read_book_registers, unsub_filler
from gen_slide_cases import SlideCase, slide_registers
from host import encode
from qlb_model import ASK, BID, BLOCK_STRIKES, BOOK_FULL, NUM_TICKS, REC_LEVEL

FOLD_QUIET = 3000  # cycles without an event of the book after the slide's slot
MAX_QTY = (1 << 32) - 1


def own_ranges(case):
    """Feed f counts from f * 2^32 + 1, because the delta checker keys stamps and latency by sequence."""
    case.next_seq = [(feed << 32) + 1 for feed in range(4)]


def flat_source(strike, vol):
    """Strike parameters with sigma*sqrt(T) = vol and c = 0."""
    return strike, vol, 1.0, -vol * vol / 2

# MID BROUGHT BACK BY A FOLD

def case_refresh_fold_mid():
    case = SlideCase('refresh_fold_mid')
    rng = random.Random(57344)
    model = case.model
    a = 0x1F0
    base = 24576
    bind(case, [(0, 0, a, base)])
    case.quiet()

    sources = {k: flat_source(57344 * (1 + rng.uniform(-0.01, 0.01)), 0.01) for k in range(32)}
    assert all(encode(*s)[3] == 0 for s in sources.values())
    chain(case, 0, 0, sources, unsub_filler(case, 0))

    case.note('mid 57340 half ticks')
    case.add(a, BID, 1, base + NUM_TICKS - 3, 5)
    case.add(a, ASK, 2, base + NUM_TICKS - 1, 5)
    case.idle(SETTLE)
    before = {k: model.strikes[k].last for k in range(32)}

    case.note('ask moved above the window, no mid')
    case.modify(a, 2, base + NUM_TICKS + 16, 5)
    assert not model.books[0].computing()
    case.idle(SETTLE)

    case.note('slide up 64, the ask side waits for the fold of its only level')
    case.host.slide(0, 0, case.next_tag(), 64)
    seq = case.add(a, BID, 3, base + NUM_TICKS - 10, 5)
    slide = model.books[0].slide
    assert slide.built == [False, True] and slide.waiting(model.books) == 1 << ASK
    assert model.books[0].mid == 57357
    record = case.pending[0]
    assert record['stamp'] == seq and record['exact']
    assert sorted(record['emitted']) == list(range(32)), 'a strike keeps its call at the new mid'
    assert all(model.strikes[k].last != before[k] for k in range(32))
    case.idle(FOLD_QUIET)
    case.wait_slide(0)
    case.quiet()
    assert case.known[0] and all(f'M {seq} {k}' in case.dlt for k in range(32))
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


# LATENCY

def rail_pair(mid, k, vol):
    """A strike at a rail for mids near mid: K at 4 mid for even k, a quarter of mid for odd k."""
    return flat_source(mid * 4 if k % 2 == 0 else mid / 4, vol)


def rail_chain(case, feed, book, strikes, centre):
    """A chain whose last two strikes are near the money and the rest at a rail, every block's
    window union holding ln S."""
    sources = {k: rail_pair(2 * centre, k, 0.05) for k in strikes[:-2]}
    sources.update({k: flat_source(2 * centre * (1 + 0.002 * (k % 2)), 0.05) for k in strikes[-2:]})
    chain(case, feed, book, sources, unsub_filler(case, feed))
    state = case.model.books[book]
    spot = state.ln_s
    for block in {k // BLOCK_STRIKES for k in strikes}:
        members = [k for k in strikes if k // BLOCK_STRIKES == block]
        windows = [case.model.strikes[k].window[state.bank] for k in members]
        assert min(w[0] for w in windows) <= spot <= max(w[1] for w in windows), f'block {block} union'


def rail_moves(case, feed, book, instr, centre, strikes, last):
    bid = centre - 1
    for price in (centre - 4, centre - 2, centre - 5):
        case.note(f'book {book} bid {bid} to {price}, {len(strikes)} strikes')
        case.modify(instr, 1, price, 5, feed=feed, latency=(40, last))
        bid = price
        record = case.pending[book]
        assert record['exact'] and sorted(record['emitted']) == strikes[-2:], record['emitted']
        assert all(not (w[0] <= case.model.books[book].ln_s <= w[1])
                   for w in (case.model.strikes[k].window[0] for k in strikes[:-2]))
        case.idle(SETTLE)


def case_latency_rail_blocks():
    case = Case('latency_rail_blocks')
    own_ranges(case)
    short, long = 0xF15, 0xE14
    bind(case, [(3, 15, short, 8192), (2, 14, long, 16384)])
    for instr, feed, centre in ((short, 3, 10240), (long, 2, 18432)):
        case.add(instr, BID, 1, centre - 1, 5, feed=feed)
        case.add(instr, ASK, 2, centre + 1, 5, feed=feed)
    case.quiet()

    first = list(range(12 * BLOCK_STRIKES))
    second = list(range(len(first), len(first) + 1024))
    rail_chain(case, 3, 15, first, 10240)
    case.idle(SETTLE)
    rail_moves(case, 3, 15, short, 10240, first, 170)

    rail_chain(case, 2, 14, second, 18432)
    case.idle(SETTLE)
    rail_moves(case, 2, 14, long, 18432, second, 40 + 512)
    return case


def near_chain(rng, strikes, centre, vol_range):
    return {k: flat_source(centre * math.exp(rng.uniform(-0.5, 0.5) * vol_range[1]), rng.uniform(*vol_range))
            for k in strikes}


def case_latency_shared_lanes():
    case = Case('latency_shared_lanes')
    own_ranges(case)
    rng = random.Random(7478)
    model = case.model
    books = [(0, 0, 0xA00, 8192), (1, 1, 0xA01, 8192), (2, 2, 0xA02, 8192)]
    centre = 10240
    bind(case, books)
    for feed, book, instr, _ in books:
        case.add(instr, BID, 1, centre - 10, 5, feed=feed)
        case.add(instr, ASK, 2, centre + 10, 5, feed=feed)
    case.quiet()
    wide = list(range(256))
    narrow = list(range(256, 288))
    busy = list(range(288, 352))
    chain(case, 0, 0, near_chain(rng, wide, 2 * centre, (0.02, 0.06)), unsub_filler(case, 0))
    chain(case, 1, 1, near_chain(rng, narrow, 2 * centre, (0.02, 0.06)), unsub_filler(case, 1))
    chain(case, 2, 2, near_chain(rng, busy, 2 * centre, (0.02, 0.06)), unsub_filler(case, 2))
    case.idle(SETTLE)

    def every_strike(book, strikes):
        record = case.pending[book]
        assert record['exact'] and sorted(record['emitted']) == strikes, f'{case.name}: book {book} refresh'

    case.note('book 1 moves while the whole chain of book 0 refreshes')
    step = 0
    for gap in (0, 6, 20, 40, 78, 1, 3, 10, 30, 60):
        step += 1
        wide_bid = centre - 10 + (8 if step % 2 else 0)
        narrow_bid = centre - 10 + (4 if step % 2 else 0)
        case.modify(0xA00, 1, wide_bid, 5, feed=0)
        every_strike(0, wide)
        case.modify(0xA01, 1, narrow_bid, 5, feed=1, gap=gap, latency=(40, 170))
        every_strike(1, narrow)
        case.idle(SETTLE)

    case.note('book 1 moves while book 2 moves its mid in every slot')
    for start in (3, 40, 101):
        step += 1
        for n in range(160):
            case.modify(0xA02, 1, centre - 10 + (n % 2) * 3, 5, feed=2, gap=1)
            if n == start:
                case.modify(0xA01, 1, centre - 10 + (4 if step % 2 else 0), 5, feed=1, gap=1,
                            latency=(40, 170))
                every_strike(1, narrow)
        case.idle(SETTLE)
    assert model.books[2].mid == 2 * centre + 3
    return case


def beside_long_chains(name, seed, instr_base, longs, runs, last_bound):
    """Books 0 to longs - 1 with 256 strikes each and book longs with 32. Each run refreshes some of
    the long chains by bid moves in consecutive slots and then moves the short chain's bid."""
    case = Case(name)
    own_ranges(case)
    rng = random.Random(seed)
    centre = 10240
    short_book = longs
    books = [(book % 4, book, instr_base + book, 8192) for book in range(longs + 1)]
    bind(case, books)
    for feed, book, instr, _ in books:
        case.add(instr, BID, 1, centre - 10, 5, feed=feed)
        case.add(instr, ASK, 2, centre + 10, 5, feed=feed)
    case.quiet()
    long_chains = [list(range(256 * book, 256 * (book + 1))) for book in range(longs)]
    short = list(range(256 * longs, 256 * longs + 32))
    for book, strikes in enumerate(long_chains):
        chain(case, book % 4, book, near_chain(rng, strikes, 2 * centre, (0.02, 0.06)), unsub_filler(case, book % 4))
    chain(case, short_book % 4, short_book, near_chain(rng, short, 2 * centre, (0.02, 0.06)),
          unsub_filler(case, short_book % 4))
    case.idle(SETTLE)

    def every_strike(book, strikes):
        record = case.pending[book]
        assert record['exact'] and sorted(record['emitted']) == strikes, f'{case.name}: book {book} refresh'

    # Q between runs, because several 256-strike chains in turn outlast the model's settle time
    step = 0
    for others in runs:
        case.note(f'book {short_book} moves while {others} other books refresh 256 strikes')
        for gap in (0, 4, 10, 30, 60, 120):
            step += 1
            for book in range(others):
                case.modify(instr_base + book, 1, centre - 10 + (8 if step % 2 else 0), 5, feed=book % 4)
                every_strike(book, long_chains[book])
            case.modify(instr_base + short_book, 1, centre - 10 + (4 if step % 2 else 0), 5, feed=short_book % 4,
                        gap=gap, latency=(40, last_bound(others)))
            every_strike(short_book, short)
            case.quiet()
    return case


def case_latency_three_books():
    return beside_long_chains('latency_three_books', 31744, 0xB00, 3, (1, 2, 3), lambda others: 170)


def case_latency_many_books():
    # The lanes take the books in turn, so the short chain's last delta is bounded by its pairs
    # times the refreshes running, twice over for the cycles that first pairs jump
    return beside_long_chains('latency_many_books', 3840, 0xC00, 15, (4, 5, 6, 8, 15),
                              lambda others: 40 + 32 * (others + 1))


# FOLD OF A FULL LEVEL

def full_level(case, instr, count, qty):
    """count asks of quantity qty with IDs from 0 just above the window, folded by a slide of 64."""
    model = case.model
    book = model.books[0]
    above = book.base + NUM_TICKS + 5
    inside = book.base + 2048
    case.note(f'{count} asks of {qty} at {above}')
    for order_id in range(count):
        case.add(instr, ASK, order_id, above, qty)
    case.add(instr, BID, count, inside, 5)
    case.add(instr, ASK, count + 1, inside + 2, 5)
    assert book.depth[ASK][above] == [count * qty, count] and not model.book_cnt[0][BOOK_FULL]
    case.idle(SETTLE)

    case.note(f'slide up 64, the fold takes {count} orders and {count * qty} lots')
    case.host.slide(0, 0, case.next_tag(), 64)
    case.add(instr, BID, count + 2, inside - 1, 5)
    slide = book.slide
    assert slide is not None and slide.built[ASK] and slide.lo <= above < slide.hi
    case.wait_slide(0)
    case.quiet()
    history = slide.history[(ASK, above)]
    assert history[-1][1:] == (count * qty, count), history

    case.note('events on the folded level')
    case.execute(instr, 1, 1)
    case.execute(instr, 2, qty)
    case.delete(instr, 3)
    case.modify(instr, 4, above, qty // 2 + 1)
    case.add(instr, ASK, count + 3, above, 7)
    case.modify(instr, 5, above + 1, qty)
    case.modify(instr, 5, above, qty)
    case.quiet()
    records = [b for b in case.lvl[-8:] if b.split()[6] == str(REC_LEVEL)]
    assert len(records) == 7 and book.levels[ASK][above][1] == count - (3 if qty == 1 else 2) + 1
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return history[-1][1:]


def case_fold_full_level():
    case = SlideCase('fold_full_level')
    a = 0x2F0
    bind(case, [(0, 0, a, 8192)])
    unsub_filler(case, 0)()
    case.quiet()
    full_level(case, a, 1 << 16, 1)

    # The table takes 65,568 orders of one book, so the level above 2^48 lots comes after a clear.
    case.clear(a)
    case.quiet()
    qty, count = full_level(case, a, (1 << 16) + 1, MAX_QTY)
    assert qty >= 1 << 48 and count >= 1 << 16
    return case


PORT_CASES = [case_refresh_fold_mid, case_latency_rail_blocks, case_latency_shared_lanes, case_latency_three_books,
              case_latency_many_books, case_fold_full_level]
