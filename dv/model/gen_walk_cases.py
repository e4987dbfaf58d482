import random

from gen_cases import bind, read_book_registers
from gen_slide_cases import SLIDE_LIMIT, Mix, Orders, SlideCase, slide_registers
from qlb_model import ASK, BID, CAM_DEPTH, HALF_SETS, NUM_BOOKS, NUM_TICKS, NUM_WAYS, OrderTable, fold0, fold1, rotl13

TABLE_WAYS = 2 * HALF_SETS * NUM_WAYS
FILLER = 0xDEAD  # an instrument no book is bound to
TRADE = {'resize': 3, 'move': 3, 'execute': 1, 'readd': 2}


# WALK PROFILE

def entering_range(case, book, shift):
    base = case.model.books[book].base
    if shift > 0:
        return base + NUM_TICKS, base + NUM_TICKS + shift
    return base + shift, base


def walk_profile(case, book, shift):
    """Rebuild adds that each set index of the walk holds for a slide of the book sent now, entering
    orders and orders beyond the new window on the market side alike."""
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
    steps = [counts.count(n) for n in range(2 * NUM_WAYS + 1)]
    case.note(f'walk of book {book}: set indexes by adds 0 to 8 {steps}, CAM adds {cam}, beyond adds {beyond}')
    return steps


def check_started(case, book):
    slide = case.model.books[book].slide
    assert slide is not None, f'{case.name}: slide of book {book} refused'
    return slide


def forget_all(orders):
    orders.ids, orders.where = [], {}


# Every price of a range gets one add, so each level record shows the level's whole state
def add_every_price(case, orders, side, low, high, ids, gap=1):
    placed = []
    for price, order_id in zip(range(low, high), ids):
        orders.add(side, price, qty=orders.rng.randrange(1, 50), order_id=order_id, gap=gap)
        placed.append(order_id)
    return placed


def resize_all(orders, ids, gap=1):
    for order_id in ids:
        entry = orders.live(order_id)
        if entry is not None:
            orders.modify(order_id, entry[4], gap=gap)


def placement(ids):
    """Where each ID lands when the IDs are added in order to an empty table."""
    table = OrderTable()
    epochs = [0] * NUM_BOOKS
    for order_id in ids:
        assert table.insert(0, order_id, 0, epochs, BID, 0, 1)
    return {order_id: entry[0] for (_, order_id), entry in table.live.items()}


def packed_ids(first_index, count):
    """IDs whose two candidate sets have one set index, 8 to an index, so the 8 fill both sets."""
    inverse = {}
    for c1 in range(HALF_SETS):
        inverse.setdefault(rotl13(c1, 2) ^ rotl13(c1, 11), []).append(c1)
    ids = []
    index = first_index
    while len(ids) < count:
        found = []
        c0 = 1
        while len(found) < 2 * NUM_WAYS:
            need = index ^ rotl13(c0, 7) ^ rotl13(index ^ c0, 11)
            found += [c0 | c1 << 13 | (index ^ c0 ^ c1) << 26 for c1 in inverse.get(need, [])]
            c0 += 1
        ids += found[:2 * NUM_WAYS]
        index += 1
    assert all(fold0(i) == fold1(i) for i in ids)
    return ids[:count]


def trade(mix, steps, gap=1):
    for _ in range(steps):
        mix.step(gap=gap)


def fill_sequential(orders, first, count, layout):
    rng = orders.rng
    for order_id in range(first, first + count):
        side, low, high = layout[order_id % len(layout)]
        orders.add(side, rng.randrange(low, high), order_id=order_id)


# CASES

def case_walk_dense_sequential():
    case = SlideCase('walk_dense_sequential')
    rng = random.Random(65536)
    base, shift = 8192, 2048
    top = base + NUM_TICKS
    a = 0x700
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, TABLE_WAYS + CAM_DEPTH)

    # Sequential IDs fill every way, so each set index holds 8 entering orders. The orders that go
    # to the CAM are the book's only bids inside the window, apart from 8 that enter.
    ids = list(range(TABLE_WAYS + CAM_DEPTH))
    where = placement(ids)
    cam = [i for i in ids if where[i] == 'cam']
    assert len(cam) == CAM_DEPTH, len(cam)
    entering_bids, entering_asks, window_bids = (top, top + 500), (top + 510, top + shift), (base + 2100, base + 3000)
    for order_id in ids:
        if order_id in cam[:CAM_DEPTH - 8]:
            side, (low, high) = BID, window_bids
        else:
            side, (low, high) = (BID, entering_bids) if order_id % 4 == 0 else (ASK, entering_asks)
        orders.add(side, rng.randrange(low, high), order_id=order_id)
    case.quiet()
    assert len(case.model.table.live) == TABLE_WAYS + CAM_DEPTH
    steps = walk_profile(case, 0, shift)
    assert steps[2 * NUM_WAYS] == HALF_SETS, steps

    mix = Mix(orders, {BID: [entering_bids, window_bids], ASK: [entering_asks]}, TRADE)
    case.note('slide up 2048 with every way entering, events at one every 2 cycles')
    case.slide(0, 0, shift)
    case.rate_check(True)
    mix.step()
    check_started(case, 0)
    trade(mix, 6000)
    case.rate_check(False)
    case.note('level port ready half the time')
    case.backpressure(50, 100)
    trade(mix, 4000)
    case.backpressure(100, 100)
    case.wait_slide(0)
    case.quiet()
    trade(mix, 300)
    case.quiet()
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


def case_walk_dense_random():
    case = SlideCase('walk_dense_random')
    rng = random.Random(4486)
    base, shift = 8192, 2048
    top = base + NUM_TICKS
    a = 0x710
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 0)

    # One order in five stays inside the window, so a set index holds 0 to 8 entering orders
    entering_bids, entering_asks, window_bids = (top, top + 500), (top + 510, top + shift), (base + 2100, top)
    ids = set()
    while len(ids) < 40000:
        ids.add(rng.getrandbits(64))
    for position, order_id in enumerate(sorted(ids, key=lambda _: rng.random())):
        kind = position % 5
        side, (low, high) = (BID, window_bids) if kind == 0 else (BID, entering_bids) if kind == 1 \
            else (ASK, entering_asks)
        orders.add(side, rng.randrange(low, high), order_id=order_id)
    case.quiet()
    assert case.model.book_cnt[0] == [0] * 5, case.model.book_cnt[0]
    steps = walk_profile(case, 0, shift)
    assert steps[0] and steps[2 * NUM_WAYS], steps

    weights = dict(TRADE, add=1, delete=1)
    mix = Mix(orders, {BID: [entering_bids, window_bids], ASK: [entering_asks]}, weights)
    orders.next_id = 1 << 63
    case.note('slide up 2048 with random IDs, events at one every 2 cycles')
    case.slide(0, 0, shift)
    case.rate_check(True)
    mix.step()
    check_started(case, 0)
    trade(mix, 4000)
    case.rate_check(False)
    case.note('level port ready 60 percent of the time')
    case.backpressure(60, 100)
    trade(mix, 3000)
    case.backpressure(100, 100)
    case.wait_slide(0)
    case.quiet()
    trade(mix, 300)
    case.quiet()
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


def case_walk_clear_queued():
    case = SlideCase('walk_clear_queued')
    rng = random.Random(1024)
    base, shift = 8192, 1024
    a = 0x720
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 0x100000)
    for _ in range(200):
        orders.add(BID, rng.randrange(base + 1100, base + 2800))

    # Two entering orders at every set index keep the queue full while the port is idle
    top = base + NUM_TICKS
    layout = [(BID, top, top + 500), (ASK, top + 510, top + shift)]
    fill_sequential(orders, 0, 2 * HALF_SETS, layout)
    case.quiet()
    walk_profile(case, 0, shift)

    case.note('clear-book with the walk queue full')
    mix = Mix(orders, {BID: [(top, top + 500)], ASK: [(top + 510, top + shift)]}, {'resize': 1, 'move': 1})
    case.slide(0, 0, shift)
    mix.step()
    check_started(case, 0)
    trade(mix, 100)
    case.idle(150)
    case.clear(a)
    assert case.model.books[0].slide is None
    forget_all(orders)

    # The dropped adds had these prices, which now lie inside the window as live levels
    case.note('adds at the prices of the dropped adds')
    reused = list(range(0, 2 * shift, 2))
    first = add_every_price(case, orders, BID, top, top + 500, reused)
    second = add_every_price(case, orders, ASK, top + 500, top + shift, reused[500:])
    case.idle(200)
    resize_all(orders, first + second)
    case.quiet()

    case.note('second slide up 1024, asks entering')
    base = case.model.books[0].base
    top = base + NUM_TICKS
    fill_sequential(orders, 0x200000, 6000, [(ASK, top, top + shift)])
    case.quiet()
    walk_profile(case, 0, shift)
    mix = Mix(orders, {BID: [(base + 2100, base + 2600)], ASK: [(top, top + shift), (top - 500, top)]}, TRADE)
    case.slide(0, 0, shift)
    mix.step()
    check_started(case, 0)
    trade(mix, 1500)
    case.wait_slide(0)
    case.quiet()

    # The next slide down rebuilds the same levels (price mod 4096) that the cleared slide's adds
    # were queued for, so a stale add that reached the ladder would show as a live ask.
    case.note('slide up, clear-book, then a slide down over the same levels in the next slot')
    base = case.model.books[0].base
    top = base + NUM_TICKS
    fill_sequential(orders, 0x300000, 8000, [(ASK, top, top + shift)])
    case.quiet()
    walk_profile(case, 0, shift)
    case.slide(0, 0, shift)
    mix.step()
    check_started(case, 0)
    trade(mix, 100)
    case.idle(150)
    case.clear(a)
    forget_all(orders)
    case.slide(0, 0, -shift)
    case.add(FILLER, BID, 1, 1, 1)
    check_started(case, 0)
    case.note('asks at every level of the dropped adds')
    low = case.model.books[0].base
    placed = add_every_price(case, orders, ASK, low, low + shift, range(0x400000, 0x400000 + shift))
    case.idle(200)
    resize_all(orders, placed)
    case.wait_slide(0)
    case.quiet()
    resize_all(orders, placed[::7])
    case.quiet()
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


def case_walk_remove_readd():
    case = SlideCase('walk_remove_readd')
    rng = random.Random(4097)
    base, shift = 8192, 1024
    a = 0x730
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 0x100000)
    for _ in range(200):
        orders.add(BID, rng.randrange(base + 1100, base + 2800))
    top = base + NUM_TICKS
    fill_sequential(orders, 0, 2 * HALF_SETS, [(BID, top, top + 400), (ASK, top + 410, top + shift)])
    case.quiet()
    walk_profile(case, 0, shift)

    # Slide, removal and add are queued together. The removal takes effect at its named sequence,
    # 200 events into the walk, and the add of the same book in the next slot.
    case.note('removal and add of the book at named sequences during its walk, same window')
    seq = case.next_seq[0]
    new_base = base + shift
    case.slide(0, 0, shift, seq=seq)
    case.host.remove_instrument(0, 0, case.next_tag(), seq=seq + 200)
    case.host.add_instrument(0, 0, a, new_base, case.next_tag(), seq=seq + 201)
    mix = Mix(orders, {BID: [(top, top + 400)], ASK: [(top + 410, top + shift)]}, {'resize': 2, 'move': 1})
    mix.step()
    check_started(case, 0)
    while case.next_seq[0] < seq + 200:
        mix.step()
    assert case.model.books[0].slide is not None
    orders.add(BID, top + 1, order_id=0x500000)
    orders.add(BID, top + 2, order_id=0x500001)
    assert case.model.books[0].slide is None and case.model.books[0].base == new_base
    forget_all(orders)
    orders.remember(0x500001)

    case.note('adds at the prices of the dropped adds')
    reused = list(range(0, 2 * shift, 2))
    placed = add_every_price(case, orders, BID, top + 3, top + 400, reused)
    placed += add_every_price(case, orders, ASK, top + 410, top + shift, reused[400:])
    case.idle(200)
    resize_all(orders, placed)
    for _ in range(100):
        orders.add(BID, rng.randrange(new_base + 200, new_base + 2000))
    case.quiet()

    case.note('second slide up 1024, removal and add with the window where it was before the slides')
    top = new_base + NUM_TICKS
    fill_sequential(orders, 0x200000, 8000, [(ASK, top, top + shift)])
    case.quiet()
    walk_profile(case, 0, shift)
    seq = case.next_seq[0]
    case.slide(0, 0, shift, seq=seq)
    case.host.remove_instrument(0, 0, case.next_tag(), seq=seq + 150)
    case.host.add_instrument(0, 0, a, base, case.next_tag(), seq=seq + 151)
    mix = Mix(orders, {BID: [(new_base + 1100, new_base + 2000)], ASK: [(top, top + shift)]}, TRADE)
    mix.step()
    check_started(case, 0)
    while case.next_seq[0] < seq + 150:
        mix.step()
    case.add(FILLER, BID, 1, 1, 1)
    case.add(FILLER, BID, 1, 1, 1)
    assert case.model.books[0].slide is None and case.model.books[0].base == base

    # The second slide's adds were queued for levels that now hold prices base + 1024 and up
    case.note('asks at every level of the dropped adds')
    forget_all(orders)
    placed = add_every_price(case, orders, ASK, base + shift, base + 2 * shift, range(0x600000, 0x600000 + shift))
    for _ in range(100):
        orders.add(BID, rng.randrange(base + 200, base + shift))
    case.idle(200)
    resize_all(orders, placed)
    case.quiet()

    case.note('third slide down 1024, completed')
    orders.next_id = 0x700000
    for _ in range(2000):
        orders.add(BID, rng.randrange(base - shift, base))
    case.quiet()
    walk_profile(case, 0, -shift)
    mix = Mix(orders, {BID: [(base - shift, base), (base + 200, base + shift)], ASK: [(base + shift, base + 2 * shift)]},
              TRADE)
    case.slide(0, 0, -shift)
    mix.step()
    check_started(case, 0)
    trade(mix, 1500)
    case.wait_slide(0)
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

    # Book 0 has the long walk. Book 1 waits behind it and book 2 is cleared now and then.
    first = Orders(case, rng, 0, a, 0, 0x100000)
    for _ in range(200):
        first.add(BID, rng.randrange(9300, 11000))
    fill_sequential(first, 0, 2 * HALF_SETS, [(BID, 12288, 12700), (ASK, 12710, 13312)])
    second = Orders(case, rng, 1, b, 1, 1 << 40)
    for side, low, high, count in ((BID, 5200, 7000, 600), (ASK, 7010, 8192, 600), (ASK, 8192, 9216, 1500)):
        for _ in range(count):
            second.add(side, rng.randrange(low, high))
    third = Orders(case, rng, 2, c, 0, 0)
    case.quiet()
    walk_profile(case, 0, shift)

    first_mix = Mix(first, {BID: [(12288, 12700), (9300, 11000)], ASK: [(12710, 13312)]}, TRADE)
    second_ranges = {BID: [(5200, 7000)], ASK: [(7010, 8192), (8192, 9216)]}
    second_mix = Mix(second, second_ranges, dict(TRADE, add=2, delete=1))

    def third_round():
        case.clear(c)
        forget_all(third)
        for n in range(6):
            third.add(n % 2, 1000 + 20 * (n % 2) + n, order_id=n)

    def traffic(steps):
        for step in range(steps):
            roll = rng.random()
            if step % 40 == 39:
                third_round()
            elif roll < 0.6:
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
    traffic(2000)

    case.note('clear-book of the waiting book, refilled and slid again')
    case.clear(b, feed=1)
    forget_all(second)
    low = case.model.books[1].base
    for side, lower, upper, count in ((BID, low + 100, low + 1800, 400), (ASK, low + 1810, low + 3000, 400),
                                      (ASK, low + NUM_TICKS, low + NUM_TICKS + shift, 1500)):
        for _ in range(count):
            second.add(side, rng.randrange(lower, upper), gap=rng.choice([1, 1, 2]))
    second_mix.ranges = {BID: [(low + 100, low + 1800)],
                         ASK: [(low + 1810, low + 3000), (low + NUM_TICKS, low + NUM_TICKS + shift)]}
    case.slide(1, 1, shift, seq=case.next_seq[1])
    second_mix.step()
    check_started(case, 1)
    assert case.model.slides[0].book == 0
    traffic(2000)
    case.wait_slide(0)

    case.note('walk of book 1 with clear-books of book 2 and trading on book 0')
    traffic(1500)
    case.wait_slide(1, 2 * SLIDE_LIMIT)
    case.quiet()
    slide_registers(case, [0, 1, 2])
    read_book_registers(case, [0, 1, 2], [0, 1])
    return case


def case_walk_beyond():
    case = SlideCase('walk_beyond')
    rng = random.Random(1331)
    shift = 1024
    books = [(0, 0, 0x750, 8192), (0, 1, 0x751, 8192), (0, 2, 0x752, 9216)]
    bind(case, books)
    count = 2500

    # Book 0 builds its bids only for the orders beyond the new top. Books 1 and 2 mix orders beyond
    # the far edge with entering ones on both sides, for a slide up and a slide down. Each book's IDs
    # pack 8 to a set index, so its steps carry 8 adds of both kinds.
    layouts = [
        ([(BID, 10000, 12288, 600), (ASK, 12288, 13312, count), (BID, 13312, 16000, count)],
         {BID: [(10000, 12288), (13312, 16000)], ASK: [(12288, 13312), (13312, 14000)]}, shift),
        ([(BID, 10000, 12288, 600), (BID, 12288, 12700, count), (ASK, 12710, 13312, count),
          (BID, 13312, 16000, count)],
         {BID: [(10000, 12288), (12288, 12700), (13312, 16000)], ASK: [(12710, 13312)]}, shift),
        ([(ASK, 11000, 13312, 600), (ASK, 8700, 9216, count), (BID, 8192, 8690, count), (ASK, 5000, 8192, count)],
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
        trade(mix, 1200)
        case.backpressure(70, 100)
        trade(mix, 600)
        case.backpressure(100, 100)
        case.wait_slide(book)
        case.quiet()
        trade(mix, 200)
        case.quiet()
    slide_registers(case, [0, 1, 2])
    read_book_registers(case, [0, 1, 2], [0])
    return case


WALK_CASES = [case_walk_dense_sequential, case_walk_dense_random, case_walk_clear_queued, case_walk_remove_readd,
              case_walk_two_books, case_walk_beyond]
