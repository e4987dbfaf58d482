import random

from gen_cases import SETTLE, Traffic, bind, chain, near_sources, read_book_registers, same_set_ids, unsub_filler
from gen_slide_cases import EVERY_KIND, SLIDE_LIMIT, Mix, Orders, SlideCase, fill, slide_registers
from gen_walk_cases import random_ids
from host import (BCMD_DONE, BOUND, CTRL, GUARD, GUARD_CNT, IRQ_ENABLE, IRQ_STATUS, PRM_STATE, PRM_STRIKE,
                  SCMD_DONE, SLIDE_CNT, SLIDE_STATUS, STALE, STATUS, book_cnt, book_state, feed_cnt)
from qlb_model import ADD, ASK, BID, BLOCK_STRIKES, MASK32, NUM_TICKS

STALLED_SLIDE = 1000000  # completion limit of a slide built behind a stalled level port


# CASE WRITER

class StressCase(SlideCase):
    def __init__(self, name):
        super().__init__(name)
        # Each feed counts in a range of its own, because the delta checker keys stamps by sequence alone.
        self.next_seq = [(feed << 32) + 1 for feed in range(4)]

    def reset(self, cycles=5):
        super().reset(cycles)
        self.running = []
        self.holding = set()
        self.held = set()

    def stage_banks(self, sources, scale):
        """Bank 0 gets the sources and bank 1 the same with the volatility scaled, so a swap moves every call."""
        for k, (strike, sigma, expiry, rate) in sorted(sources.items()):
            assert self.host.stage(k, 0, (strike, sigma, expiry, rate)) == 0
            assert self.host.stage(k, 1, (strike, sigma * scale, expiry, rate)) == 0

    def stage_shadow(self, book, sources, scale):
        shadow = self.model.books[book].bank ^ 1
        for k, (strike, sigma, expiry, rate) in sorted(sources.items()):
            assert self.host.stage(k, shadow, (strike, sigma * scale, expiry, rate)) == 0

    def burst(self, step, count, rest):
        for _ in range(count):
            step(0)
        self.idle(rest)


def after_reset(case, strikes=()):
    """Registers that a reset must have cleared, with the command FIFOs empty."""
    case.read(STATUS)
    case.read(BOUND)
    case.read(STALE)
    case.read(SLIDE_STATUS, 0x1FFFF)
    case.read(SLIDE_CNT)
    case.read(GUARD)
    case.read(IRQ_STATUS)
    case.read(BCMD_DONE, 0x80000000)
    case.read(SCMD_DONE, 0x80000000)
    for book in range(3):
        case.read(book_state(book))
        for code in range(5):
            case.read(book_cnt(book, code))
    for feed in range(2):
        for code in range(4):
            case.read(feed_cnt(feed, code))
    for k in strikes:
        case.write(PRM_STRIKE, k)
        case.read(PRM_STATE, 0xFFFFFE0F)


def random_steps(rng, steppers, count, gap=1):
    for _ in range(count):
        rng.choice(steppers)(gap)


# BACKPRESSURE

def case_stress_trickle():
    case = StressCase('stress_trickle')
    rng = random.Random(7001)
    a, b, c = 0x9A0, 0x9A1, 0x9A2
    bind(case, [(0, 0, a, 8192), (0, 1, b, 4096), (1, 2, c, 0)])
    quotes = Traffic(case, rng, 0, a, 0, 10240, 8192)
    other = Traffic(case, rng, 2, c, 1, 2048, 0)
    for _ in range(40):
        quotes.step()
        other.step()
    slider = Orders(case, rng, 1, b, 0, 1 << 40)
    fill(slider, BID, 5000, 6000, 80)
    fill(slider, ASK, 6010, 7000, 80)
    fill(slider, ASK, 8192, 9216, 400)
    case.quiet()
    sources = near_sources(rng, range(256), 2 * quotes.centre)
    chain(case, 0, 0, sources, unsub_filler(case, 0))
    side_sources = near_sources(rng, range(512, 576), 2 * other.centre)
    chain(case, 1, 2, side_sources, unsub_filler(case, 1))
    case.stage_shadow(0, sources, 1.3)
    case.stage_shadow(2, side_sources, 0.8)
    case.idle(SETTLE)
    mix = Mix(slider, {BID: [(5100, 6000)], ASK: [(6010, 7000), (8192, 9216)]}, EVERY_KIND)
    steppers = [lambda gap: quotes.step(gap=gap), lambda gap: other.step(gap=gap), lambda gap: mix.step(gap=gap)]
    host, tag = case.host, case.next_tag

    case.note('one event every 2 cycles, no backpressure')
    case.rate_check(True)
    random_steps(rng, steppers, 400)
    case.rate_check(False)
    case.quiet()

    case.note('level port at 3 percent and delta port at 2, slide and swaps in flight')
    seq = case.next_seq[0]
    case.slide(0, 1, 1024, seq=seq + 5)
    assert host.bank_swap(0, 0, tag(), seq=seq + 40) == 0
    assert host.bank_swap(0, 0, tag(), seq=seq + 140) == 0
    assert host.bank_swap(1, 2, tag(), seq=case.next_seq[1] + 30) == 0
    case.backpressure(3, 2)
    random_steps(rng, steppers, 300)
    case.backpressure(100, 100)
    random_steps(rng, steppers, 200)
    case.quiet()
    case.wait_slide(1, STALLED_SLIDE)
    case.quiet()

    case.note('one event every 2 cycles and bursts of 16 after the backpressure')
    case.rate_check(True)
    random_steps(rng, steppers, 300)
    for _ in range(6):
        case.burst(rng.choice(steppers), 16, 24)
    random_steps(rng, steppers, 200)
    case.rate_check(False)
    case.quiet()

    case.note('level port at 1 percent')
    case.backpressure(1, 100)
    random_steps(rng, steppers, 150)
    case.backpressure(100, 100)
    case.quiet()

    case.note('delta port at 1 percent while the mids move')
    case.backpressure(100, 1)
    for _ in range(200):
        (quotes if rng.random() < 0.7 else other).step()
    case.backpressure(100, 100)
    case.quiet()

    case.note('bursts of 1 to 5 percent on both ports, second slide and swaps in flight')
    fill(slider, BID, 4200, 5100, 100)
    case.quiet()
    seq = case.next_seq[0]
    case.slide(0, 1, -1024, seq=seq + 3)
    assert host.bank_swap(0, 0, tag(), seq=seq + 20) == 0
    assert host.bank_swap(0, 0, tag(), seq=seq + 90) == 0
    assert host.bank_swap(1, 2, tag(), seq=case.next_seq[1] + 10) == 0
    for _ in range(8):
        case.backpressure(rng.randint(1, 5), rng.randint(1, 5))
        random_steps(rng, steppers, 50)
        case.backpressure(100, 100)
        random_steps(rng, steppers, 40)
    case.quiet()
    case.wait_slide(1, STALLED_SLIDE)
    case.quiet()
    case.rate_check(True)
    random_steps(rng, steppers, 300)
    case.rate_check(False)
    case.quiet()
    slide_registers(case, [1])
    read_book_registers(case, range(3), range(2))
    case.read(SCMD_DONE)
    return case


# COMMAND FIFOS

def case_stress_cmd_fifos():
    case = StressCase('stress_cmd_fifos')
    rng = random.Random(7002)
    host, tag = case.host, case.next_tag
    start = list(case.next_seq)
    instr = [0x9B0 + book for book in range(16)]
    centre = 10240

    # Strikes of a block that no chain holds before their add, so a first result never repeats a shown one
    def fresh(f):
        return (8 + f) * BLOCK_STRIKES + 2

    for f in range(4):
        block = 2 * f
        strikes = list(range(block * BLOCK_STRIKES, (block + 2) * BLOCK_STRIKES)) + [fresh(f) + n for n in range(6)]
        case.stage_banks(near_sources(rng, strikes, 2 * centre), 1.25)

    case.note('book FIFOs filled with named commands, with the refusals')
    for f in range(4):
        s, book = start[f], 4 * f
        assert host.add_instrument(f, book, instr[book], 8192, tag(), seq=s + 10) == 0
        assert host.stale_clear(f, book, tag(), seq=s + 10) == 2
        assert host.stale_clear(f, book, tag(), seq=s + 3) == 2
        assert host.add_instrument(f, book + 1, instr[book + 1], 8192, tag(), seq=s + 20) == 0
        assert host.stale_clear(f, book, tag(), seq=s + 30) == 0
        assert host.add_instrument(f, book + 2, instr[book + 2], 0, tag(), seq=s + 40) == 0
        assert host.add_instrument(f, book + 3, instr[book + 3], 0, tag(), seq=s + 50) == 2
        assert host.add_instrument(f, book + 3, instr[book + 3], 0, tag()) == 2

    case.note('sched FIFOs filled, two commands on one sequence, the refusals')
    for f in range(4):
        s, book, block = start[f], 4 * f, 2 * f
        assert host.add_block(f, book, block, 0xFFFF, tag(), seq=s + 10) == 0
        assert host.add_block(f, book + 1, block + 1, 0xFFFF, tag(), seq=s + 10) == 0
        assert host.remove_strike(f, book, block * BLOCK_STRIKES, tag(), seq=s + 5) == 2
        assert host.add_strike(f, book + 1, block * BLOCK_STRIKES + 7, tag(), seq=s + 15) == 0
        assert host.bank_swap(f, book, tag(), seq=s + 15) == 0
        assert host.bank_swap(f, book + 1, tag(), seq=s + 15) == 0
        assert host.remove_strike(f, book, block * BLOCK_STRIKES + 3, tag(), seq=s + 25) == 0
        assert host.add_strike(f, book, fresh(f), tag(), seq=s + 40) == 0
        assert host.remove_block(f, book + 1, block + 1, tag(), seq=s + 41) == 0
        assert host.bank_swap(f, book, tag(), seq=s + 50) == 2
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)

    case.note('events below the named sequences apply nothing')
    for _ in range(10):
        for f in range(4):
            unsub_filler(case, f)()
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    case.read(BOUND)

    case.note('one beat past every named sequence, then one command per event, back to back')
    serial = [0x100]

    def order(f, n, gap=0):
        book = 4 * f + n % 3
        serial[0] += 1
        side = serial[0] % 2
        price = (centre if book % 4 < 2 else 2048) + (rng.randint(2, 30) if side == ASK else -rng.randint(2, 30))
        case.add(instr[book], side, serial[0], price, rng.randint(1, 99), feed=f, gap=gap)

    for f in range(4):
        case.add(instr[4 * f], BID, 1, centre - 1, 5, feed=f, seq=start[f] + 45, gap=0)
    for f in range(4):
        case.add(instr[4 * f], ASK, 2, centre + 1, 5, feed=f, gap=0)
    for n in range(30):
        for f in range(4):
            order(f, n)
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    case.read(BOUND)
    case.read(STALE)
    read_book_registers(case, range(16), range(4))

    case.note('pushes after the drain, named at or below the last named push')
    for f in range(4):
        s, book = start[f], 4 * f
        assert host.stale_clear(f, book, tag(), seq=s + 40) == 2
        assert host.stale_clear(f, book, tag(), seq=s + 41) == 0
        assert host.bank_swap(f, book, tag(), seq=s + 40) == 2
        assert host.bank_swap(f, book, tag(), seq=s + 41) == 0
        assert host.bank_swap(f, book, tag(), seq=s + 41) == 0
    case.read(STATUS)

    case.note('an old beat takes no command, a BAD_TYPE beat does')
    for f in range(4):
        case.ev(ADD, BID, instr[4 * f], 0x77, centre, 3, feed=f, seq=case.next_seq[f] - 3)
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    for f in range(4):
        case.ev(5, BID, instr[4 * f], 0x78, centre, 3, feed=f)
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    for f in range(4):
        case.ev(6, ASK, instr[4 * f + 1], 0x79, centre, 3, feed=f)
    case.quiet()
    case.read(STATUS)
    for f in range(4):
        case.read(feed_cnt(f, 1))
        case.read(feed_cnt(f, 3))

    case.note('RESYNC with named commands due at the new baseline')
    for f in range(4):
        s, book = start[f], 4 * f
        assert host.stale_clear(f, book + 1, tag(), seq=s + 100) == 0
        assert host.add_strike(f, book, 2 * f * BLOCK_STRIKES + 9, tag(), seq=s + 100) == 0
    case.write(CTRL, 0xF)
    for f in range(4):
        case.ev(ADD, ASK, instr[4 * f], 0x200 + f, centre + 3, 4, feed=f, seq=start[f] + 150)
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    for f in range(4):
        case.read(feed_cnt(f, 0))

    case.note('immediate commands wait behind named ones')
    for f in range(4):
        s, book = start[f], 4 * f
        assert host.stale_clear(f, book + 2, tag(), seq=s + 160) == 0
        assert host.stale_clear(f, book, tag()) == 0
        assert host.bank_swap(f, book, tag(), seq=s + 160) == 0
        assert host.bank_swap(f, book, tag()) == 0
    while case.next_seq[0] < start[0] + 160:
        for f in range(4):
            order(f, case.next_seq[f], gap=1)
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    for f in range(4):
        order(f, 0, gap=1)
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    for f in range(4):
        order(f, 1, gap=1)
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)

    case.note('sched FIFO of feed 0 full while the delta port is at 5 percent')
    seq = case.next_seq[0]
    pushes = [lambda s: host.bank_swap(0, 0, tag(), seq=s),
              lambda s: host.add_strike(0, 0, fresh(0) + 1, tag(), seq=s),
              lambda s: host.remove_strike(0, 0, fresh(0), tag(), seq=s),
              lambda s: host.add_strike(0, 0, fresh(0) + 2, tag(), seq=s),
              lambda s: host.bank_swap(0, 0, tag(), seq=s),
              lambda s: host.add_strike(0, 0, fresh(0) + 3, tag(), seq=s),
              lambda s: host.remove_strike(0, 0, fresh(0) + 1, tag(), seq=s),
              lambda s: host.add_strike(0, 0, fresh(0) + 4, tag(), seq=s)]
    for n, push in enumerate(pushes):
        assert push(seq + n // 2) == 0
    assert host.bank_swap(0, 0, tag(), seq=seq + 9) == 2
    case.backpressure(100, 5)

    # Order 2 is the only ask at centre + 1, so every move of it moves the mid
    for n in range(40):
        case.modify(instr[0], 2, centre + 1 if n % 2 else centre + 40, 5)
    case.backpressure(100, 100)
    case.quiet()
    case.read(STATUS)
    case.read(SCMD_DONE)
    read_book_registers(case, range(16), range(4))
    case.read(IRQ_STATUS)
    return case


# SLIDES ON EVERY BOOK

def case_stress_slide_many():
    case = StressCase('stress_slide_many')
    rng = random.Random(7003)
    base = 8192
    top = base + NUM_TICKS
    instr = [0x9C0 + book for book in range(16)]
    bind(case, [(book % 4, book, instr[book], base) for book in range(16)])
    for _ in range(4):
        for feed in range(4):
            unsub_filler(case, feed)()

    # Sequential IDs from book * 512 give every book set indexes of its own
    books = [Orders(case, rng, book, instr[book], book % 4, book * 512) for book in range(16)]

    # Book layouts, each with its shift
    plain = [(BID, base + 1000, base + 1500, 60), (ASK, base + 1510, base + 2500, 60)]
    layouts = {
        0: (1024, plain + [(ASK, top, top + 1024, 250)]),
        1: (-1024, plain + [(BID, base - 1024, base, 250), (ASK, base - 600, base - 1, 20)]),
        2: (512, [(BID, base + 1000, base + 2000, 80), (BID, top, top + 512, 40)]),
        3: (64, []),
        4: (1024, [(BID, base - 500, base, 40), (ASK, top + 100, top + 900, 150)]),
        5: (4032, [(BID, base + 4032, base + 4060, 10), (ASK, base + 4070, top, 10), (ASK, top, top + 4032, 300)]),
        6: (-4032, [(BID, base, base + 25, 10), (ASK, base + 30, base + 60, 10), (BID, base - 4032, base, 300)]),
        7: (1408, plain + [(ASK, top, top + 1408, 200)]),
        8: (-2048, plain + [(BID, base - 2048, base, 200)]),
        9: (1024, plain + [(ASK, top, top + 1024, 150), (BID, top, top + 40, 10)]),
        10: (512, plain + [(ASK, top, top + 512, 150)]),
        11: (-512, plain + [(BID, base - 512, base, 150)]),
        12: (192, plain + [(ASK, top, top + 192, 100)]),
        13: (-64, plain + [(BID, base - 64, base, 40)]),
        14: (1472, plain + [(ASK, top, top + 1472, 150)]),
        15: (-1984, plain + [(BID, base - 1984, base, 150), (ASK, 100, 200, 5)]),
    }
    for book, (shift, plan) in layouts.items():
        for side, low, high, count in plan:
            fill(books[book], side, low, high, count)
    case.quiet()
    chain(case, 0, 0, near_sources(rng, range(0, 32), case.model.books[0].mid), unsub_filler(case, 0))
    case.idle(SETTLE)

    window = {BID: [(base + 1000, base + 1500)], ASK: [(base + 1510, base + 2500)]}
    mixes = {book: Mix(books[book], window, {'resize': 2, 'move': 1, 'execute': 1, 'readd': 1})
             for book in (0, 1, 7, 8, 9, 10, 11, 12)}

    def traffic(count):
        for _ in range(count):
            book = rng.choice(sorted(mixes))
            if case.model.books[book].bound and books[book].ids:
                mixes[book].step()

    case.note('a slide on every book, four per feed, in consecutive slots')
    for feed in range(4):
        seq = case.next_seq[feed]
        for n, book in enumerate(range(feed, 16, 4)):
            case.slide(feed, book, layouts[book][0], seq=seq + n)
    for n in range(4):
        for feed in range(4):
            unsub_filler(case, feed)()
    order = [slide.book for slide in case.model.slides]
    assert len(order) == 16, order
    case.rate_check(True)
    traffic(100)
    case.rate_check(False)
    case.idle(100)

    case.note('second slide of a queued book, clear-books and removals of queued books, back to back')
    case.slide(1, 9, 64)
    case.add(instr[9], BID, 0x99, base + 1200, 3, feed=1)
    for book in (1, 7, 10, 11, 12):
        case.clear(instr[book], feed=book % 4, gap=0)
        books[book].ids, books[book].where = [], {}
    for book in (8, 13, 14, 15):
        case.host.remove_instrument(book % 4, book, case.next_tag(), seq=case.next_seq[book % 4])
        books[book].ids, books[book].where = [], {}
    case.host.add_instrument(0, 8, instr[8], base + 4096, case.next_tag(), seq=case.next_seq[0] + 1)
    for feed in (0, 0, 1, 2, 3):
        unsub_filler(case, feed)()
    assert [s.book for s in case.model.slides] == [0, 2, 3, 4, 5, 6, 9]
    low = case.model.books[8].base
    fill(books[8], BID, low + 1000, low + 1500, 40)
    fill(books[8], ASK, low + 1510, low + 2500, 40)
    mixes[8].ranges = {BID: [(low + 1000, low + 1500)], ASK: [(low + 1510, low + 2500)]}

    # The clear leaves the window where the slide put it
    low = case.model.books[7].base
    fill(books[7], BID, low + 1000, low + 1500, 40)
    fill(books[7], ASK, low + 1510, low + 2500, 40)
    fill(books[7], ASK, low + NUM_TICKS, low + NUM_TICKS + 960, 100)
    mixes[7].ranges = {BID: [(low + 1000, low + 1500)], ASK: [(low + 1510, low + 2500)]}
    case.idle(100)
    case.slide(3, 7, 960)
    unsub_filler(case, 3)()
    assert case.model.slides[-1].book == 7

    # Each slide waits for every build accepted before it
    limits = {}
    for position, slide in enumerate(case.model.slides):
        limits[slide.book] = (position + 1) * SLIDE_LIMIT
    case.note(f'builds in the order {[s.book for s in case.model.slides]}')
    while case.model.slides:
        slide = case.model.slides[0]
        traffic(100)
        case.wait_slide(slide.book, limits[slide.book])
    case.quiet()

    case.note('every book trades after its slide')
    for book in range(16):
        state = case.model.books[book]
        bid, ask = state.best(BID), state.best(ASK)
        low = state.base
        price = bid + 1 if bid is not None and (ask is None or ask - bid > 1) else low + 2000
        case.add(instr[book], BID, 0x5000 + book, price, 4, feed=book % 4)
        case.add(instr[book], ASK, 0x5100 + book, max(price + 5, ask or 0), 4, feed=book % 4)
    case.quiet()
    slide_registers(case, range(16))
    read_book_registers(case, range(16), range(4))
    return case


# RESET IN FLIGHT

def case_stress_reset():
    case = StressCase('stress_reset')
    rng = random.Random(7004)
    a, b, c = 0x9D0, 0x9D1, 0x9D2
    steppers = []

    # Orders 1 and 2 of book 0 hold its best bid and ask, so moving order 2 moves the mid
    def setup(strikes=32, shadow=False):
        bind(case, [(0, 0, a, 8192), (0, 1, b, 4096), (1, 2, c, 0)])
        for _ in range(2):
            unsub_filler(case, 0)()
        unsub_filler(case, 1)()
        case.add(a, BID, 1, 10239, 10)
        case.add(a, ASK, 2, 10241, 10)
        deep = Orders(case, rng, 0, a, 0, 1 << 40)
        fill(deep, BID, 9000, 10000, 60)
        fill(deep, ASK, 10500, 11500, 60)
        other = Traffic(case, rng, 2, c, 1, 2048, 0)
        for _ in range(30):
            other.step()
        slider = Orders(case, rng, 1, b, 0, 1 << 44)
        fill(slider, BID, 5000, 6000, 60)
        fill(slider, ASK, 6010, 7000, 60)
        fill(slider, ASK, 8192, 9216, 300)
        fill(slider, BID, 3000, 4096, 100)
        case.quiet()
        sources = near_sources(rng, range(strikes), 20480)
        chain(case, 0, 0, sources, unsub_filler(case, 0))
        chain(case, 1, 2, near_sources(rng, range(512, 528), 2 * other.centre), unsub_filler(case, 1))
        if shadow:
            case.stage_shadow(0, sources, 1.3)
        case.idle(SETTLE)
        deep_mix = Mix(deep, {BID: [(9000, 10000)], ASK: [(10500, 11500)]},
                       {'resize': 2, 'move': 1, 'execute': 1, 'readd': 1})
        slide_mix = Mix(slider, {BID: [(5100, 6000)], ASK: [(6010, 7000), (8192, 9216)]}, EVERY_KIND)
        steppers[:] = [lambda gap: deep_mix.step(gap=gap), lambda gap: other.step(gap=gap),
                       lambda gap: slide_mix.step(gap=gap)]

    def steps(count):
        random_steps(rng, steppers, count)

    def move_mid(ask):
        case.modify(a, 2, ask, 10)

    setup(shadow=True)
    case.note('three swaps, then reset 300 events into a slide walk')
    seq = case.next_seq[0]
    for n in range(3):
        assert case.host.bank_swap(0, 0, case.next_tag(), seq=seq + 10 * n + 5) == 0
    steps(100)
    case.slide(0, 1, 1024)
    steps(300)
    assert case.model.books[1].slide is not None
    case.reset(5)
    after_reset(case, [0, 31, 512])

    setup(256)
    case.note('a slide and a refresh complete after the reset')
    case.slide(0, 1, 1024)
    steps(400)
    case.wait_slide(1)
    case.quiet()
    move_mid(10300)
    case.idle(SETTLE)

    case.note('reset 20 cycles into a refresh of 256 strikes')
    move_mid(10460)
    case.idle(20)
    case.reset(3)
    after_reset(case, [0, 1, 2, 3])

    setup(64)
    case.note('reset of one cycle with both ports at 2 percent and commands queued')
    seq = case.next_seq[0]
    assert case.host.stale_clear(0, 0, case.next_tag(), seq=seq + 5000) == 0
    assert case.host.bank_swap(0, 0, case.next_tag(), seq=seq + 5000) == 0
    assert case.host.bank_swap(1, 2, case.next_tag(), seq=case.next_seq[1] + 5000) == 0
    case.slide(0, 1, 1024, seq=seq + 20)
    case.backpressure(2, 2)
    for n in range(120):
        if n % 4 == 0:
            move_mid(10242 + n % 50)
        else:
            steps(1)
    case.reset(1)
    case.backpressure(100, 100)
    after_reset(case)

    setup(64)
    case.note('reset during a slide, a queued slide and a refresh, level port at 5 percent')
    case.host.add_instrument(1, 3, 0x9D3, 8192, case.next_tag(), seq=case.next_seq[1])
    unsub_filler(case, 1)()
    queued = Orders(case, rng, 3, 0x9D3, 1, 1 << 44)
    fill(queued, BID, 9000, 10000, 40)
    fill(queued, ASK, 10010, 11000, 40)
    fill(queued, ASK, 12288, 13312, 200)
    case.quiet()
    case.slide(0, 1, 1024)
    steps(20)
    case.slide(1, 3, 1024)
    steps(20)
    assert len(case.model.slides) == 2
    case.backpressure(5, 100)
    steps(60)
    move_mid(10400)
    case.idle(10)
    case.reset(2)
    case.backpressure(100, 100)
    after_reset(case, [0, 63])

    setup()
    case.note('normal trading after the last reset')
    case.slide(0, 1, 1024)
    case.rate_check(True)
    steps(600)
    case.rate_check(False)
    case.wait_slide(1)
    case.quiet()
    move_mid(10350)
    case.idle(SETTLE)
    read_book_registers(case, range(3), range(2))
    slide_registers(case, [1])
    return case


# ORDER TABLE AND CAM

def case_stress_table():
    case = StressCase('stress_table')
    rng = random.Random(7005)
    a, b = 0x9E0, 0x9E1
    bind(case, [(0, 0, a, 0), (0, 1, b, 0)])
    case.add(a, BID, 1, 990, 5)
    case.add(a, ASK, 2, 1010, 5)
    case.add(b, BID, 1, 990, 5)
    case.add(b, ASK, 2, 1010, 5)
    groups = [same_set_ids(24, rng.getrandbits(64)) for _ in range(4)]
    table = case.model.table

    def price(side):
        return rng.randint(991, 999) if side == BID else rng.randint(1001, 1009)

    def add(instr, order_id, gap):
        side = order_id & 1
        case.add(instr, side, order_id, price(side), rng.randint(1, 500), gap=gap)

    case.note('book 0 fills four set pairs and the CAM, back to back')
    for group in groups:
        for order_id in group[:16]:
            add(a, order_id, rng.choice([0, 1]))
    assert sum(1 for entry in table.cam if entry is not None) == 32
    add(a, groups[0][16], 0)
    assert case.model.book_cnt[0][2] == 1

    case.note('delete and add in the in-flight window')
    cam_orders = [k[1] for k, v in table.live.items() if k[0] == 0 and v[0] == 'cam']
    for gap in (0, 1, 2, 3):
        case.delete(a, cam_orders.pop(), gap=gap)
        add(a, groups[gap][17], gap)
        add(a, groups[gap][18], gap)
        case.idle(8)
        group = groups[3 - gap]
        victim = next(i for i in group[:16] if (0, i) in table.live and table.live[(0, i)][0] != 'cam')
        case.delete(a, victim, gap=gap)
        case.delete(a, cam_orders.pop(), gap=gap)
        for order_id in group[19:22]:
            add(a, order_id, gap)
        case.idle(8)
    for gap in (0, 1, 2, 3):
        order_id = cam_orders.pop()
        entry = table.live[(0, order_id)]
        for _ in range(2):
            case.delete(a, order_id, gap=gap)
            add(a, order_id, gap)
            case.modify(a, order_id, entry[4], 7, gap=gap)
            case.execute(a, order_id, 3, gap=gap)
            case.modify(a, order_id, price(entry[3]), 9, gap=gap)
            case.execute(a, order_id, 9, gap=gap)
            add(a, order_id, gap)
        case.idle(8)
    case.quiet()
    read_book_registers(case, [0, 1], [0])

    case.note('the same IDs on book 1, in the slots next to book 0')
    live0 = [k[1] for k in table.live if k[0] == 0 and k[1] > 2]
    rng.shuffle(live0)
    for order_id in live0[:8]:
        add(b, order_id, 0)
    for order_id in live0[8:16]:
        case.delete(a, order_id, gap=0)
        add(b, order_id, 0)
        case.modify(b, order_id, 998, 4, gap=0)
        case.modify(a, order_id, 998, 4, gap=0)
    case.quiet()
    read_book_registers(case, [0, 1], [0])

    case.note('clear-book of book 0, then adds of both books into its entries, back to back')
    case.clear(a, gap=0)
    ids = [order_id for group in groups for order_id in group]
    rng.shuffle(ids)
    for n, order_id in enumerate(ids):
        add(a if n % 3 == 0 else b, order_id, 0 if n % 4 else 1)
    case.quiet()
    read_book_registers(case, [0, 1], [0])

    case.note('removal and add of book 1 in consecutive slots, its IDs added again at once')
    seq = case.next_seq[0]
    case.host.remove_instrument(0, 1, case.next_tag(), seq=seq)
    case.host.add_instrument(0, 1, b, 0, case.next_tag(), seq=seq + 1)
    case.add(a, BID, 3, 992, 5)
    for n, order_id in enumerate(ids):
        add(b if n % 2 else a, order_id, 0)
    case.quiet()
    read_book_registers(case, [0, 1], [0])

    case.note('random IDs over 32 set indexes of both halves')
    case.clear(a)
    case.clear(b)
    case.add(a, BID, 1, 990, 5)
    case.add(a, ASK, 2, 1010, 5)
    pool = random_ids(rng, 600, 5000, 32)
    members = set(pool)
    for order_id in pool[:300]:
        add(rng.choice([a, b]), order_id, rng.choice([0, 0, 1]))
    case.quiet()
    read_book_registers(case, [0, 1], [0])
    for burst in range(120):
        for _ in range(16):
            live = [k for k in table.live if k[1] in members]
            roll = rng.random()
            if live and roll < 0.4:
                book, order_id = rng.choice(live)
                instr = a if book == 0 else b
                case.delete(instr, order_id, gap=0)
                if rng.random() < 0.5:
                    add(instr, order_id, 0)
            elif live and roll < 0.6:
                book, order_id = rng.choice(live)
                entry = table.live[(book, order_id)]
                instr = a if book == 0 else b
                if rng.random() < 0.5:
                    case.modify(instr, order_id, price(entry[3]), rng.randint(1, 500), gap=0)
                else:
                    case.execute(instr, order_id, rng.randint(1, entry[5]), gap=0)
            else:
                add(rng.choice([a, b]), rng.choice(pool), 0)
        case.idle(20)
    case.quiet()
    assert case.model.book_cnt[0][2] + case.model.book_cnt[1][2] > 20
    read_book_registers(case, [0, 1], [0])
    case.read(IRQ_STATUS)
    return case


# WIDE VALUES AND IRQ CLEARS

def quoted_book(case, rng, top_seq, start):
    """Book 0 on feed 0 with orders 1 and 2 at its best and a chain of 4 strikes, sequences from top_seq - start."""
    a = 0x9F0
    case.next_seq[0] = top_seq - start
    bind(case, [(0, 0, a, 8192), (1, 1, 0x9F1, 0)])
    case.add(a, BID, 1, 10239, 5)
    case.add(a, ASK, 2, 10241, 5)
    case.quiet()
    sources = near_sources(rng, range(4), 20480)
    chain(case, 0, 0, sources, unsub_filler(case, 0))
    case.stage_shadow(0, sources, 1.5)
    case.idle(SETTLE)
    return a


def top_sequences(case, rng, top_seq):
    """Feed 0 runs up to top_seq, with a gap, an old beat and named commands at the top."""
    a, host, tag = 0x9F0, case.host, case.next_tag
    case.note(f'sequences up to {top_seq} with named commands at the top')
    assert host.stale_clear(0, 0, tag(), seq=top_seq - 200) == 0
    assert host.stale_clear(0, 0, tag(), seq=top_seq) == 0
    assert host.stale_clear(0, 0, tag(), seq=top_seq) == 2
    assert host.bank_swap(0, 0, tag(), seq=top_seq) == 0
    assert host.bank_swap(0, 0, tag(), seq=top_seq) == 0
    while case.next_seq[0] < top_seq - 300:
        unsub_filler(case, 0)()
    case.ev(ADD, BID, a, 3, 10200, 5, seq=top_seq - 210)
    case.ev(ADD, BID, a, 4, 10201, 5, seq=top_seq - 215)
    case.add(a, BID, 5, 10202, 5)
    order_id = 0x100
    while case.next_seq[0] < top_seq:
        order_id += 1
        side = rng.randrange(2)
        case.add(a, side, order_id, 10230 if side == BID else 10250, 3, gap=rng.choice([1, 1, 20]))
    case.idle(SETTLE)
    case.modify(a, 2, 10240, 5)
    assert case.next_seq[0] == top_seq + 1
    case.quiet()
    case.read(STATUS)
    case.read(BCMD_DONE)
    case.read(SCMD_DONE)
    case.read(book_state(0))
    case.read(feed_cnt(0, 0))
    case.read(feed_cnt(0, 1))


def case_stress_seq_top():
    case = StressCase('stress_seq_top')
    rng = random.Random(7007)
    quoted_book(case, rng, (1 << 64) - 1, 600)
    top_sequences(case, rng, (1 << 64) - 1)
    return case


def case_stress_wrap():
    case = StressCase('stress_wrap')
    rng = random.Random(7006)
    top_seq = (1 << 63) - 1
    quoted_book(case, rng, top_seq, 1200)
    host, tag = case.host, case.next_tag
    b = 0x9F1

    case.note('bank generation through 256, swaps in consecutive slots and apart')
    for round_number in range(33):
        seq = case.next_seq[0]
        for n in range(8):
            assert host.bank_swap(0, 0, tag(), seq=seq + n) == 0
        for n in range(8):
            case.add(0xDEAD, BID, 1, 1, 1, gap=1 if round_number % 2 else 60)
        case.quiet()
        if round_number % 4 == 0 or round_number >= 30:
            case.read(book_state(0))
            case.read(SCMD_DONE)
    assert case.model.books[0].gen == 264 % 256
    top_sequences(case, rng, top_seq)

    case.note('level totals above 32 bits on book 1')
    case.add(b, ASK, 1, 2100, 5, feed=1)
    for n in range(80):
        case.add(b, BID, 0x1000 + n, 2000, MASK32, feed=1, gap=rng.choice([0, 1]))
    case.modify(b, 0x1000, 2000, 1, feed=1)
    case.modify(b, 0x1001, 2000, MASK32 - 1, feed=1)
    case.execute(b, 0x1002, MASK32 - 1, feed=1)
    case.execute(b, 0x1003, MASK32, feed=1)
    case.execute(b, 0x1004, MASK32, feed=1, gap=0)
    case.modify(b, 0x1005, 2001, MASK32, feed=1, gap=0)
    case.modify(b, 0x1006, 2001, MASK32, feed=1, gap=0)
    case.execute(b, 0x1007, 1, feed=1, gap=0)
    for n in range(8, 80, 3):
        case.delete(b, 0x1000 + n, feed=1, gap=0)
    case.quiet()
    read_book_registers(case, [0, 1], [0, 1])

    # Each run sets every source but SLIDE_DONE. The clear after the first run races with its
    # sources, and the second run starts 60 cycles later, so only the second decides the bits.
    case.note('IRQ sources with a clear right behind them')
    case.write(IRQ_ENABLE, 0x1FF)
    case.write(IRQ_STATUS, 0x1FF)

    def sources_once(gap):
        case.ev(ADD, ASK, b, 0x2000, 2200, 5, feed=1, seq=case.next_seq[1] + 3, gap=gap)
        case.ev(ADD, ASK, b, 0x2001, 2200, 5, feed=1, seq=case.next_seq[1] - 2, gap=0)
        case.add(0xDEAD, BID, 1, 1, 1, feed=1, gap=0)
        case.delete(b, 0x7777, feed=1, gap=0)
        unsub_filler(case, 1)()

    for round_number in range(6):
        first = case.next_seq[1] + 4
        second = first + 7
        for seq in (first, second):
            assert host.stale_clear(1, 1, tag(), seq=seq) == 0
            assert host.remove_instrument(1, 5, tag(), seq=seq + 1) == 0
            assert host.bank_swap(1, 1, tag(), seq=seq) == 0
        sources_once(1)
        case.write(IRQ_STATUS, 0x1FF)
        sources_once(60)
        case.quiet()
        case.read(IRQ_STATUS)
        case.write(IRQ_STATUS, 1 << round_number)
        case.read(IRQ_STATUS)
        case.write(IRQ_STATUS, 0x1FF)
        case.read(IRQ_STATUS)
        case.write(CTRL, 0x100)
        sources_once(60)
        case.quiet()
        read_book_registers(case, [1, 5], [1])
        case.read(IRQ_STATUS)
        case.write(IRQ_STATUS, 0x1FF)
    return case


# GUARD AND SLIDE EDGES

def case_stress_guard():
    case = StressCase('stress_guard')
    rng = random.Random(7008)
    base = 8192
    top = base + NUM_TICKS
    a, b = 0xA00, 0xA01
    bind(case, [(0, 0, a, base), (0, 1, b, base)])
    orders = Orders(case, rng, 0, a, 0, 0x100)
    fill(orders, BID, base + 1100, base + 2000, 100)
    fill(orders, ASK, base + 2010, base + 3000, 100)
    fill(orders, ASK, top, top + 1024, 250)
    fill(orders, BID, base + 200, base + 1000, 60)
    other = Orders(case, rng, 1, b, 0, 0x10000)
    fill(other, BID, base + 1100, base + 2000, 60)
    fill(other, ASK, base + 2010, base + 3000, 60)
    fill(other, ASK, top, top + 512, 80)
    case.quiet()
    asks = [i for i in orders.ids if orders.live(i)[3] == ASK and orders.live(i)[4] < base + 3000]
    touched = [0]

    # Every event moves a window ask, so no slot leaves a ladder cycle free
    def busy(count, gap=1):
        for step in range(count):
            order_id = asks[step % len(asks)]
            price = orders.live(order_id)[4]
            orders.modify(order_id, base + 2010 + (price - base - 2009) % 990, gap=gap)

    def wait(book):
        touched[0] += len(case.model.books[book].slide.history)
        case.wait_slide(book)

    case.note('guard at 1 slot, slide up 1024 under price-moving modifies')
    case.write(GUARD, 1)
    case.slide(0, 0, 1024)
    busy(10000)
    wait(0)
    case.quiet()

    case.note('guard at 0, which is 256 slots, slide down 1024')
    case.write(GUARD, 0)
    case.read(GUARD)
    case.slide(0, 0, -1024)
    busy(10000)
    wait(0)
    case.quiet()

    # The walk of the table takes about 9,000 cycles, and the folds come after it
    case.note('guard moved from 16 to 1 and to 0 during the folds of one slide')
    case.write(GUARD, 16)
    case.slide(0, 0, 1024)
    busy(4500)
    case.write(GUARD, 1)
    busy(1500)
    case.write(GUARD, 0)
    busy(4000)
    wait(0)
    case.quiet()
    case.report(GUARD_CNT, touched[0], 'guard_slots')

    case.note('slide and clear-book in one slot, then a slide in the next slot')
    case.write(GUARD, 16)
    case.slide(0, 1, 512)
    case.clear(b)
    other.ids, other.where = [], {}
    assert case.model.books[1].slide is None and case.model.books[1].base == base + 512
    case.slide(0, 1, -512)
    case.add(b, BID, 0x20000, base + 1500, 3, gap=0)
    fill(other, ASK, base + 1510, base + 2000, 40, gap=0)
    wait(1)
    case.quiet()

    case.note('slide refused busy in the next slot, removal in the slot after, add in the one after that')
    seq = case.next_seq[0]
    case.slide(0, 1, 512, seq=seq)
    case.slide(0, 1, 64, seq=seq + 1)
    case.host.remove_instrument(0, 1, case.next_tag(), seq=seq + 2)
    case.host.add_instrument(0, 1, b, base, case.next_tag(), seq=seq + 3)
    for n in range(4):
        case.add(b, ASK, 0x20100 + n, base + 1600 + n, 2, gap=0)
    other.ids, other.where = [], {}
    assert case.model.books[1].slide is None and case.model.books[1].bound
    fill(other, BID, base + 1100, base + 1500, 40, gap=0)
    fill(other, ASK, top, top + 256, 60, gap=0)
    case.slide(0, 1, 256)
    case.add(b, BID, 0x20200, base + 1400, 2)
    busy(300)
    wait(1)
    case.quiet()
    slide_registers(case, [0, 1])
    read_book_registers(case, [0, 1], [0])
    return case


# REFRESHES OF EVERY BOOK

def case_stress_refresh_all():
    case = StressCase('stress_refresh_all')
    rng = random.Random(7009)
    instr = [0xA10 + book for book in range(16)]
    bind(case, [(book % 4, book, instr[book], 8192) for book in range(16)])
    for _ in range(4):
        for feed in range(4):
            unsub_filler(case, feed)()

    # Orders 1 and 2 of every book hold its best bid and ask, the rest sit deep
    for book in range(16):
        case.add(instr[book], BID, 1, 10239, 5, feed=book % 4)
        case.add(instr[book], ASK, 2, 10241, 5, feed=book % 4)
        for n in range(10):
            case.add(instr[book], n % 2, 0x10 + n, 9500 - n if n % 2 == 0 else 11000 + n, 3, feed=book % 4)
    case.quiet()
    sources = {}
    for book in range(16):
        strikes = range(book * BLOCK_STRIKES, (book + 1) * BLOCK_STRIKES)
        sources[book] = near_sources(rng, strikes, 20480)
        chain(case, book % 4, book, sources[book], unsub_filler(case, book % 4))
    for book in (0, 5, 10, 15):
        case.stage_shadow(book, sources[book], 1.4)
    case.idle(SETTLE)
    asks = [10241] * 16

    def move(book, gap=1):
        asks[book] = 10241 + (asks[book] - 10240) % 40
        case.modify(instr[book], 2, asks[book], 5, feed=book % 4, gap=gap)

    case.note('a mid change on a random book in every slot')
    case.rate_check(True)
    for _ in range(1500):
        move(rng.randrange(16))
    case.rate_check(False)
    case.quiet()

    case.note('delta port at 2 percent, swaps on four books')
    for book in (0, 5, 10, 15):
        assert case.host.bank_swap(book % 4, book, case.next_tag(), seq=case.next_seq[book % 4] + 20) == 0
    case.backpressure(100, 2)
    for _ in range(600):
        move(rng.randrange(16))
    case.backpressure(100, 100)
    for _ in range(600):
        move(rng.randrange(16))
    case.quiet()

    case.note('every book in 16 consecutive slots, then idle')
    for _ in range(40):
        for book in rng.sample(range(16), 16):
            move(book, gap=0)
        case.idle(rng.choice([24, 60, 200]))
    case.quiet()
    read_book_registers(case, range(16), range(4))
    return case


STRESS_CASES = [case_stress_trickle, case_stress_cmd_fifos, case_stress_slide_many, case_stress_reset,
                case_stress_table, case_stress_wrap, case_stress_seq_top, case_stress_guard, case_stress_refresh_all]


def main():
    import multiprocessing
    import sys
    from gen_cases import build

    names = sys.argv[1:]
    makers = [m for m in STRESS_CASES if not names or m.__name__[5:] in names]
    with multiprocessing.Pool(2) as pool:
        for line in pool.imap(build, makers):
            print(line, flush=True)


if __name__ == '__main__':
    main()
