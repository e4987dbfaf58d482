import random

from gen_cases import bind, read_book_registers
from gen_slide_cases import SLIDE_LIMIT, Mix, Orders, SlideCase, slide_registers
from qlb_model import ASK, BID, HALF_SETS, NUM_TICKS, NUM_WAYS, fold0, fold1, rotl13

STEP_WAYS = 2 * NUM_WAYS  # entries one walk step reads, both halves of one set index
FILLER = 0xDEAD  # an instrument no book is bound to
TRADE = {'resize': 3, 'move': 3, 'execute': 1, 'readd': 2}


# ORDER IDS

def packed_ids(first_index, count):
    """IDs whose two candidate sets have one set index, 8 to an index, so each 8 fill both sets."""
    inverse = {}
    for c1 in range(HALF_SETS):
        inverse.setdefault(rotl13(c1, 2) ^ rotl13(c1, 11), []).append(c1)
    ids = []
    index = first_index
    while len(ids) < count:
        found = []
        c0 = 1
        while len(found) < STEP_WAYS:
            need = index ^ rotl13(c0, 7) ^ rotl13(index ^ c0, 11)
            found += [c0 | c1 << 13 | (index ^ c0 ^ c1) << 26 for c1 in inverse.get(need, [])]
            c0 += 1
        ids += found[:STEP_WAYS]
        index += 1
    assert all(fold0(i) == fold1(i) for i in ids)
    return ids[:count]


def random_ids(rng, count, first_index, indexes):
    """Random 64-bit IDs whose two candidate sets both lie in a range of set indexes."""
    ids = set()
    while len(ids) < count:
        word = rng.getrandbits(64)
        low = (first_index + rng.randrange(indexes)) ^ fold0(word) ^ (word & 0x1FFF)
        order_id = (word & ~0x1FFF) | low
        if first_index <= fold1(order_id) < first_index + indexes:
            ids.add(order_id)
    return sorted(ids, key=lambda _: rng.random())


# WALK PROFILE

def entering_range(case, book, shift):
    base = case.model.books[book].base
    if shift > 0:
        return base + NUM_TICKS, base + NUM_TICKS + shift
    return base + shift, base


def walk_profile(case, book, shift):
    """Rebuild adds that each set index holds for a slide of the book sent now, entering orders and
    orders beyond the new window on the market side alike."""
    low, high = entering_range(case, book, shift)
    counts = [0] * HALF_SETS
    cam = beyond = 0
    for (owner, _), (half, index, _, side, price, _) in case.model.table.live.items():
        far = side == BID and price >= high if shift > 0 else side == ASK and price < low
        if owner != book or not (low <= price < high or far):
            continue
        beyond += far
        if half == 'cam':
            cam += 1
        else:
            counts[index] += 1
    steps = [counts.count(n) for n in range(STEP_WAYS + 1)]
    case.note(f'walk of book {book}: set indexes by adds 0 to 8 {steps}, CAM adds {cam}, beyond adds {beyond}')
    return steps


# HELPERS

def check_started(case, book):
    slide = case.model.books[book].slide
    assert slide is not None, f'{case.name}: slide of book {book} refused'
    return slide


def forget_all(orders):
    orders.ids, orders.where = [], {}


def trade(mix, steps, gap=1):
    for _ in range(steps):
        mix.step(gap=gap)


def fill(orders, ids, layout):
    """Adds the IDs in order, each to the side and price range of the layout entry in turn."""
    rng = orders.rng
    for position, order_id in enumerate(ids):
        side, low, high = layout[position % len(layout)]
        orders.add(side, rng.randrange(low, high), order_id=order_id)


# Each level of the range gets one add, so its record shows the level's whole state
def add_every_price(orders, side, low, high, ids):
    placed = []
    for price, order_id in zip(range(low, high), ids):
        orders.add(side, price, qty=orders.rng.randrange(1, 50), order_id=order_id)
        placed.append(order_id)
    return placed


def resize_all(orders, ids):
    for order_id in ids:
        entry = orders.live(order_id)
        if entry is not None:
            orders.modify(order_id, entry[4])


# CASES

def slide_under_load(case, mix, book, shift, ready, events):
    """Slides the book with events at one every 2 cycles under the rate check, then with the level
    port ready part of the time, and waits for the build."""
    case.note(f'slide of book {book} up {shift}, events at one every 2 cycles')
    case.slide(0, book, shift)
    case.rate_check(True)
    mix.step()
    check_started(case, book)
    trade(mix, events[0])
    case.rate_check(False)
    case.note(f'level port ready {ready} percent of the time')
    case.backpressure(ready, 100)
    trade(mix, events[1])
    case.backpressure(100, 100)
    case.wait_slide(book)
    case.quiet()
    trade(mix, 200)
    case.quiet()


def case_walk_dense_steps():
    case = SlideCase('walk_dense_steps')
    rng = random.Random(6144)
    base, shift = 8192, 2048
    top = base + NUM_TICKS
    a, b = 0x700, 0x710
    bind(case, [(0, 0, a, base), (0, 1, b, base)])
    window_bids, entering_bids, entering_asks = (base + 2100, base + 3000), (top, top + 500), (top + 510, top + shift)

    # Book 0 fills every way of 384 set indexes in a row with entering orders, 8 to a step
    dense = Orders(case, rng, 0, a, 0, 1 << 60)
    for _ in range(16):
        dense.add(BID, rng.randrange(*window_bids))
    fill(dense, packed_ids(1024, 384 * STEP_WAYS), [(BID, *entering_bids)] + [(ASK, *entering_asks)] * 3)

    # Book 1 has random IDs confined to 384 other set indexes, with one order in five inside the
    # window, so its steps carry 0 to 8 adds
    spread = Orders(case, rng, 1, b, 0, 1 << 60)
    layout = [(BID, window_bids[0], top), (BID, *entering_bids)] + [(ASK, *entering_asks)] * 3
    fill(spread, random_ids(rng, 2250, 2048, 384), layout)
    case.quiet()
    assert case.model.book_cnt[:2] == [[0] * 5] * 2, case.model.book_cnt[:2]

    ranges = {BID: [entering_bids, window_bids], ASK: [entering_asks]}
    steps = walk_profile(case, 0, shift)
    assert steps[STEP_WAYS] == 384, steps
    slide_under_load(case, Mix(dense, ranges, TRADE), 0, shift, 50, (1000, 600))
    steps = walk_profile(case, 1, shift)
    assert all(steps[1:]), steps
    slide_under_load(case, Mix(spread, ranges, dict(TRADE, add=1, delete=1)), 1, shift, 60, (1000, 500))
    slide_registers(case, [0, 1])
    read_book_registers(case, [0, 1], [0])
    return case


def case_walk_clear_queued():
    case = SlideCase('walk_clear_queued')
    rng = random.Random(1024)
    base, shift = 8192, 1024
    top = base + NUM_TICKS
    a = 0x720
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 1 << 60)
    for _ in range(64):
        orders.add(BID, rng.randrange(base + 1100, base + 2800))

    # Sequential IDs give every set index one or two entering orders, more than the queue sends on
    # while the port is idle, so the queue is full wherever the walk is
    entering_bids, entering_asks = (top, top + 500), (top + 510, top + shift)
    fill(orders, range(3 * HALF_SETS // 2), [(BID, *entering_bids), (ASK, *entering_asks)])
    case.quiet()
    walk_profile(case, 0, shift)

    case.note('slide up 1024, clear-book with the walk queue full')
    mix = Mix(orders, {BID: [entering_bids], ASK: [entering_asks]}, {'resize': 1, 'move': 1})
    case.slide(0, 0, shift)
    mix.step()
    check_started(case, 0)
    trade(mix, 100)
    case.idle(150)
    case.clear(a)
    assert case.model.books[0].slide is None
    forget_all(orders)

    # The slide down rebuilds the levels (price mod 4096) that the dropped adds were queued for.
    # A dropped bid would reach its rebuild, and a dropped ask would show as a live ask.
    case.note('slide down 1024 in the next slot, over the levels of the dropped adds')
    case.slide(0, 0, -shift)
    case.add(FILLER, BID, 1, 1, 1)
    check_started(case, 0)
    low = case.model.books[0].base
    reused = range(0, 4 * shift, 4)
    placed = add_every_price(orders, BID, low, low + 500, reused)
    placed += add_every_price(orders, ASK, low + 510, low + shift, reused[510:])
    case.idle(200)
    resize_all(orders, placed)
    mix = Mix(orders, {BID: [(low, low + 500)], ASK: [(low + 510, low + shift)]}, TRADE)
    trade(mix, 300)
    case.wait_slide(0)
    case.quiet()
    resize_all(orders, placed[::5])
    case.quiet()
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


def case_walk_remove_readd():
    case = SlideCase('walk_remove_readd')
    rng = random.Random(4097)
    base, shift = 8192, 1024
    top = base + NUM_TICKS
    a = 0x730
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 1 << 60)
    for _ in range(64):
        orders.add(BID, rng.randrange(base + 1100, base + 2800))
    entering_bids, entering_asks = (top, top + 400), (top + 410, top + shift)
    fill(orders, range(3 * HALF_SETS // 4), [(BID, *entering_bids), (ASK, *entering_asks)])
    case.quiet()
    walk_profile(case, 0, shift)

    # The slide, the removal and the add are queued together. The removal takes effect at its named
    # sequence, 200 events into the walk, and the add of the same book, with the window where it was
    # before the slide, in the next slot.
    case.note('slide up 1024, removal and add of the book at named sequences during its walk')
    seq = case.next_seq[0]
    case.slide(0, 0, shift, seq=seq)
    case.host.remove_instrument(0, 0, case.next_tag(), seq=seq + 200)
    case.host.add_instrument(0, 0, a, base, case.next_tag(), seq=seq + 201)
    mix = Mix(orders, {BID: [entering_bids], ASK: [entering_asks]}, {'resize': 2, 'move': 1})
    mix.step()
    check_started(case, 0)
    while case.next_seq[0] < seq + 200:
        mix.step()
    assert case.model.books[0].slide is not None
    orders.add(BID, base + 2000)
    orders.add(BID, base + 2001)
    assert case.model.books[0].slide is None and case.model.books[0].base == base
    forget_all(orders)

    # The dropped adds were queued for levels that now hold the prices base to base + 1024
    case.note('adds at every level of the dropped adds')
    reused = range(0, 2 * shift, 2)
    placed = add_every_price(orders, BID, base + 2, base + 400, reused)
    placed += add_every_price(orders, ASK, base + 410, base + shift, reused[410:])
    case.idle(200)
    resize_all(orders, placed)
    for _ in range(300):
        orders.add(BID, rng.randrange(base - shift, base))
    case.quiet()

    case.note('second slide, down 1024, completed')
    walk_profile(case, 0, -shift)
    mix = Mix(orders, {BID: [(base - shift, base), (base + 2, base + 400)], ASK: [(base + 410, base + shift)]},
              TRADE)
    case.slide(0, 0, -shift)
    mix.step()
    check_started(case, 0)
    trade(mix, 600)
    case.wait_slide(0)
    case.quiet()
    resize_all(orders, placed[::5])
    case.quiet()
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


def case_walk_two_books():
    case = SlideCase('walk_two_books')
    rng = random.Random(2222)
    shift = 1024
    a, b, c = 0x740, 0x741, 0x742
    bind(case, [(0, 0, a, 8192), (1, 1, b, 4096), (0, 2, c, 0)])

    # Book 0 has the long walk, book 1 slides behind it and book 2 is cleared now and then
    first = Orders(case, rng, 0, a, 0, 1 << 60)
    for _ in range(64):
        first.add(BID, rng.randrange(9300, 11000))
    fill(first, range(HALF_SETS // 2), [(BID, 12288, 12700), (ASK, 12710, 13312)])
    second = Orders(case, rng, 1, b, 1, 1 << 40)
    for side, low, high, count in ((BID, 5200, 7000, 100), (ASK, 7010, 8192, 100), (ASK, 8192, 9216, 400)):
        for _ in range(count):
            second.add(side, rng.randrange(low, high), gap=0)
    third = Orders(case, rng, 2, c, 0, 0)
    case.quiet()
    walk_profile(case, 0, shift)

    first_mix = Mix(first, {BID: [(12288, 12700), (9300, 11000)], ASK: [(12710, 13312)]}, TRADE)
    second_mix = Mix(second, {BID: [(5200, 7000)], ASK: [(7010, 8192), (8192, 9216)]}, dict(TRADE, add=2, delete=1))

    def clear_third():
        case.clear(c)
        forget_all(third)
        for n in range(4):
            third.add(n % 2, 1000 + 20 * (n % 2) + n, order_id=n)

    def traffic(steps):
        for step in range(steps):
            if step % 40 == 39:
                clear_third()
            elif rng.random() < 0.6:
                first_mix.step()
            else:
                second_mix.step()

    case.note('slide of book 1 waits behind the walk of book 0')
    case.slide(0, 0, shift)
    case.slide(1, 1, shift, seq=case.next_seq[1])
    first_mix.step()
    second_mix.step()
    check_started(case, 0)
    check_started(case, 1)
    traffic(600)

    case.note('clear-book of the waiting book, refilled and slid again')
    case.clear(b, feed=1)
    forget_all(second)
    low = case.model.books[1].base
    entering = (low + NUM_TICKS, low + NUM_TICKS + shift)
    ranges = {BID: [(low + 100, low + 1800)], ASK: [(low + 1810, low + 3000), entering]}
    for side, (lower, upper) in ((BID, ranges[BID][0]), (ASK, ranges[ASK][0]), (ASK, entering), (ASK, entering)):
        for _ in range(100):
            second.add(side, rng.randrange(lower, upper), gap=0)
    second_mix.ranges = ranges
    case.slide(1, 1, shift, seq=case.next_seq[1])
    second_mix.step()
    check_started(case, 1)
    assert case.model.slides[0].book == 0
    traffic(600)
    case.wait_slide(0)

    case.note('walk of book 1 with clear-books of book 2 and trading on book 0')
    traffic(600)
    case.wait_slide(1, 2 * SLIDE_LIMIT)
    case.quiet()
    slide_registers(case, [0, 1, 2])
    read_book_registers(case, [0, 1, 2], [0, 1])
    return case


def case_walk_beyond():
    case = SlideCase('walk_beyond')
    rng = random.Random(1331)
    shift = 1024
    books = [(0, 0, 0x750, 8192), (0, 1, 0x751, 9216)]
    bind(case, books)

    # Book 0 builds its bids only for the orders beyond the new top, book 1 mixes asks beyond the new
    # base with entering orders of both sides. The IDs of each book pack 8 to a set index, in a
    # random order of kinds, so a step carries both kinds of add.
    layouts = [
        ([(BID, 10000, 12288, 150), (ASK, 12288, 13312, 700), (BID, 13312, 16000, 700)],
         {BID: [(10000, 12288), (13312, 16000)], ASK: [(12288, 13312), (13312, 14000)]}, shift),
        ([(ASK, 11000, 13312, 150), (ASK, 8700, 9216, 350), (BID, 8192, 8690, 350), (ASK, 5000, 8192, 700)],
         {BID: [(8192, 8690)], ASK: [(11000, 13312), (8700, 9216), (5000, 8192)]}, -shift),
    ]
    mixes = []
    for (feed, book, instr, base), (plan, ranges, _) in zip(books, layouts):
        orders = Orders(case, rng, book, instr, feed, (book + 1) << 50)
        slots = [(side, low, high) for side, low, high, number in plan for _ in range(number)]
        rng.shuffle(slots)
        for (side, low, high), order_id in zip(slots, packed_ids(1000 + 2000 * book, len(slots))):
            orders.add(side, rng.randrange(low, high), order_id=order_id)
        mixes.append(Mix(orders, ranges, dict(TRADE, add=1, delete=1)))
    case.quiet()

    for (feed, book, instr, base), (plan, ranges, slide_shift), mix in zip(books, layouts, mixes):
        case.note(f'slide of book {book} by {slide_shift} with orders beyond the new window')
        walk_profile(case, book, slide_shift)
        case.slide(feed, book, slide_shift)
        mix.step()
        slide = check_started(case, book)
        assert slide.built[slide.market], f'{case.name}: market side of book {book} not built'
        trade(mix, 500)
        case.backpressure(70, 100)
        trade(mix, 300)
        case.backpressure(100, 100)
        case.wait_slide(book)
        case.quiet()
        trade(mix, 200)
        case.quiet()
    slide_registers(case, [0, 1])
    read_book_registers(case, [0, 1], [0])
    return case


WALK_CASES = [case_walk_dense_steps, case_walk_clear_queued, case_walk_remove_readd,
              case_walk_two_books, case_walk_beyond]
