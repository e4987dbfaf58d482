import random

from gen_cases import SETTLE, bind, read_book_registers
from gen_slide_cases import Mix, Orders, SlideCase, chain_on, fill, slide_registers
from host import GUARD_CNT
from qlb_model import ASK, BID, BOOK_FULL, NUM_TICKS

FULL_ORDERS = 65500  # sequential IDs, short of the 65,568 that the table takes
TOP_ORDERS = 48  # per side, inside the window before and after the slide
SLIDE_EVENTS = 70000  # one every 2 cycles for the whole slide limit
MOVE_SHARE = 0.2  # price-moving modifies on the folding (ask) side


# CASES

def case_slide_full_entering():
    case = SlideCase('slide_full_entering')
    rng = random.Random(65536)
    model = case.model
    base = 8192
    a = 0x680
    shift = 2048
    bind(case, [(0, 0, a, base)])

    # Order plan
    bid_range = (base + 2400, base + 2800)
    ask_range = (base + 2810, base + 3200)
    entering_range = (base + NUM_TICKS, base + NUM_TICKS + shift)
    plan = [bid_range] * TOP_ORDERS + [ask_range] * TOP_ORDERS
    plan += [entering_range] * (FULL_ORDERS - len(plan))
    rng.shuffle(plan)
    sides = [BID if low == bid_range[0] else ASK for low, _ in plan]
    bids = [i for i, s in enumerate(sides) if s == BID]
    top_asks = [i for i, (low, _) in enumerate(plan) if low == ask_range[0]]
    entering = [i for i, (low, _) in enumerate(plan) if low == entering_range[0]]

    def price_in(order_id, avoid=None):
        low, high = plan[order_id]
        while True:
            price = rng.randrange(low, high)
            if price != avoid:
                return price

    # Fill
    for order_id, (low, high) in enumerate(plan):
        case.add(a, sides[order_id], order_id, rng.randrange(low, high), rng.randrange(1, 1000))
    case.quiet()
    assert len(model.table.live) == FULL_ORDERS, len(model.table.live)
    assert not model.book_cnt[0][BOOK_FULL]

    # Live entering orders
    live = list(entering)
    where = {order_id: n for n, order_id in enumerate(live)}

    # Keep one order deleted at a time, so that its re-add always finds the way it left. With
    # more deleted at once, an earlier re-add can take the way a later one needs.
    dead = None

    def forget(order_id):
        n = where.pop(order_id)
        last = live.pop()
        if last != order_id:
            live[n] = last
            where[last] = n

    def remember(order_id):
        where[order_id] = len(live)
        live.append(order_id)

    case.note(f'slide up {shift} with {FULL_ORDERS} live orders, {len(entering)} of them entering')
    case.slide(0, 0, shift)
    case.rate_check(True)
    moves = 0
    for step in range(SLIDE_EVENTS):
        roll = rng.random()
        if roll < MOVE_SHARE:
            order_id = rng.choice(top_asks) if rng.random() < 0.1 else rng.choice(live)
            entry = model.table.lookup(0, order_id)
            case.modify(a, order_id, price_in(order_id, entry[4]), rng.randrange(1, 1000))
            moves += 1
        elif roll < 0.45:
            order_id = rng.choice(live) if rng.random() < 0.9 else rng.choice(bids + top_asks)
            entry = model.table.lookup(0, order_id)
            case.modify(a, order_id, entry[4], rng.randrange(1, 1000))
        elif roll < 0.55:
            order_id = rng.choice(bids)
            entry = model.table.lookup(0, order_id)
            case.modify(a, order_id, price_in(order_id, entry[4]), rng.randrange(1, 1000))
        elif roll < 0.65:
            order_id = rng.choice(bids) if step % 8 == 0 else rng.choice(live)
            entry = model.table.lookup(0, order_id)
            if entry[5] > 1:
                case.execute(a, order_id, rng.randrange(1, entry[5]))
            else:
                case.modify(a, order_id, entry[4], rng.randrange(2, 1000))
        elif dead is None:
            dead = rng.choice(live)
            case.delete(a, dead)
            forget(dead)
        else:
            case.add(a, ASK, dead, price_in(dead), rng.randrange(1, 1000))
            remember(dead)
            dead = None
    case.rate_check(False)
    assert not model.book_cnt[0][BOOK_FULL], f'{case.name}: a re-add was refused'
    folds = len(model.books[0].slide.history)
    case.note(f'{moves} of {SLIDE_EVENTS} events moved an ask')
    case.wait_slide(0)
    case.quiet()
    case.report(GUARD_CNT, folds, 'guard_slots')
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


OWN_EVENTS = 10000  # one every 2 cycles, 20,000 cycles, past the slide's completion at about 17,000
OWN_KINDS = {'add': 3, 'resize': 2, 'move': 2, 'delete': 1, 'execute': 1}


# The bid side is the market side and built, so it waits until its folds reach a level, and the
# book is crossed once they have (bids above the old top, asks in the middle). Its deltas are
# those of the chain before the slide and of the market set after it. The events run on past the
# completion record, which came 16,926 cycles after the slide's beat on seeds 1 to 3.
def case_slide_own_events():
    """A slide up 128 whose only events are its own book's, one every 2 cycles, while it folds."""
    case = SlideCase('slide_own_events')
    rng = random.Random(128)
    base = 8192
    a = 0x6A0
    shift = 128
    top = base + NUM_TICKS
    market = base + NUM_TICKS // 2
    bind(case, [(0, 0, a, base)])
    case.backpressure(100, 100)
    orders = Orders(case, rng, 0, a, 0, 0x100)
    bids, asks = (market - 20, market), (market + 1, market + 21)
    fill(orders, BID, *bids, 10)
    fill(orders, ASK, *asks, 10)
    case.quiet()
    chain_on(case, rng, 0, 0, range(0, 16))
    case.idle(SETTLE)

    # Bids above the top that enter, asks above it that enter or stay beyond, orders below the base
    fill(orders, BID, top, top + shift, 6)
    fill(orders, ASK, top, top + 192, 6)
    fill(orders, BID, base - 64, base, 6)
    fill(orders, ASK, base - 64, base, 6)
    case.quiet()

    entering = (top, top + shift)
    mix = Mix(orders, {BID: [bids, entering], ASK: [asks, entering]}, OWN_KINDS)
    case.note(f'immediate slide up {shift}, then only book 0 events, one every 2 cycles, while it folds')
    case.host.slide(0, 0, case.next_tag(), shift)
    case.rate_check(True)
    orders.add(BID, rng.randrange(*bids))
    assert case.model.books[0].slide is not None, f'{case.name}: the slide was not accepted'
    for _ in range(OWN_EVENTS):
        mix.step(gap=1)
    case.rate_check(False)
    case.wait_slide(0)
    case.quiet()

    case.note('book 0 cleared and given a market again, so its mid and deltas come back')
    case.clear(a)
    bid_id, _ = orders.add(BID, market - 5, 5)
    ask_id, _ = orders.add(ASK, market + 5, 5)
    case.idle(SETTLE)
    for bid, ask in ((market - 3, market + 5), (market - 3, market + 2), (market - 8, market + 2),
                     (market, market + 9)):
        orders.modify(bid_id, bid, 5)
        orders.modify(ask_id, ask, 5)
        case.idle(SETTLE)
    case.quiet()
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


REVIEW_CASES = [case_slide_full_entering, case_slide_own_events]
