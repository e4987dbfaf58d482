import random

from gen_cases import Case, bind, chain, near_sources, read_book_registers, unsub_filler
from host import BCMD_DONE, GUARD, GUARD_CNT, IRQ_STATUS, SLIDE_CNT, SLIDE_STATUS, book_cnt, exact_call
from qlb_model import ASK, BID, NUM_TICKS, call_delta

SLIDE_LIMIT = 140000  # cycles from the slide's event beat to its completion record
FOLD_GAP = 40  # idle cycles after the completion of a book whose fold deltas are known


# CASE WRITER WITH SLIDES

class SlideCase(Case):
    def __init__(self, name, **files):
        super().__init__(name, **files)
        self.holding = set()  # books whose deltas may be held by a waiting side
        self.held = set()  # books held since the last settle
        self.returned = set()  # holding books whose mid the fold update has brought back
        self.passed = set()  # holding books with an event of their feed after their last slot
        self.running = []  # slides with a SLIDE line and no end yet
        self.slot_vlines = 0
        self.errors = {}  # (mid, strike, parameters, source) -> (call, error)

    def ev(self, etype, side, instr, order_id, price, qty, **kw):
        model = self.model
        start = len(self.lvl)
        self.slot_vlines = len(self.vlines)
        seq = super().ev(etype, side, instr, order_id, price, qty, **kw)

        # window tolerance per beat of a sliding book
        beats = self.lvl[start:]
        marked = []
        for text in beats:
            book = int(text.split()[1])
            slide = model.books[book].slide
            if slide is not None:
                marked.append(f'WAIT {slide.waiting(model.books)}')
            marked.append(text)
        self.lvl[start:] = marked

        for slide in model.started:
            self.lvl.append(f'SLIDE {slide.feed} {slide.seq} {slide.book} {slide.base} {slide.lo} '
                            f'{slide.hi} {int(slide.built[BID])} {int(slide.built[ASK])}')
            self.running.append(slide)
        model.started = []
        for slide in [s for s in self.running if s.end is not None]:
            self.lvl.append(f'END {slide.feed} {slide.seq} {slide.end}')
            self.history(slide)
            self.running.remove(slide)

        slot_books = {int(text.split()[1]) for text in beats}
        feed = kw.get('feed', 0)
        if model.last_seq[feed] == seq:
            for book in sorted(self.holding - self.returned - slot_books):
                if model.books[book].feed == feed:
                    self.fold_stamp(book, seq)
        for book in slot_books:
            self.hold(book, seq)
        return seq

    # A fold that ends a wait between slots brings the mid back with the newest accepted sequence
    # of the feed, which can be any event of the feed, so each one may carry the book's deltas.
    # The stamp of the book's refresh is then unknown.
    def fold_stamp(self, book, seq):
        self.allow(book, seq)
        self.passed.add(book)
        if book in self.pending:
            self.pending[book]['exact'] = False

    # A waiting side takes the mid away, and the mid comes back in a later slot of the book with
    # that slot's stamp, so every such slot may carry the deltas of the book's current mid.
    def hold(self, book, seq):
        state = self.model.books[book]
        waiting = state.slide is not None and state.slide.waiting(self.model.books)
        self.passed.discard(book)
        if not waiting and book not in self.holding:
            return
        if waiting:
            self.holding.add(book)
        else:
            self.holding.discard(book)
            if book in self.returned:
                self.returned.discard(book)
                record = self.pending.get(book)
                if record is not None and record.get('stamp') == seq:
                    record['exact'] = False
        self.held.add(book)
        self.known[book] = False
        self.allow(book, seq, self.vlines[self.slot_vlines:])

    def allow(self, book, seq, slot_vlines=()):
        """V lines for every strike of the book's chain at its current mid with this stamp."""
        state = self.model.books[book]
        if not state.computing() or not state.chain:
            return
        present = {(v['stamp'], v['strike']) for v in slot_vlines}
        for k in sorted(state.chain):
            if (seq, k) in present:
                continue
            strike = self.model.strikes[k]
            key = (state.mid, k, strike.prm[state.bank], strike.source[state.bank])
            if key not in self.errors:
                call = call_delta(state.ln_s, strike.prm[state.bank])
                self.errors[key] = call, abs(call / 32768 - exact_call(state.mid, strike.source[state.bank]))
            call, error = self.errors[key]
            self.vlines.append(dict(stamp=seq, book=book, gen=state.gen, bank=state.bank, strike=k, call=call,
                                    error=error, omit=False, position=len(self.dlt)))
            self.dlt.append(None)
            self.chained.add(k)

    # Once the outputs are quiet after the last slot that could hold, the book's refreshed
    # deltas are those of its current mid again. The refresh of a book that may still wait is
    # decided only when its mid comes back, so it stays pending through the settle.
    def settle(self):
        waiting = {book: self.pending.pop(book) for book in self.holding - self.returned if book in self.pending}
        super().settle()
        self.pending.update(waiting)
        for book in list(self.held):
            if book in self.holding and book not in self.returned:
                self.known[book] = False
            else:
                self.known[book] = self.model.books[book].computing()
                self.held.discard(book)

    def history(self, slide):
        for (side, price), entries in sorted(slide.history.items()):
            for at, qty, count in entries:
                self.lvl.append(f'H {slide.feed} {slide.seq} {side} {price} {at} {qty} {count}')

    # SLIDE LINES

    def slide(self, feed, book, shift, seq=None, tag=None):
        """Queues a slide for the next event of the feed, or the event with sequence seq."""
        return self.host.slide(feed, book, self.next_tag() if tag is None else tag, shift,
                               seq=self.next_seq[feed] if seq is None else seq)

    def wait_slide(self, book, limit=SLIDE_LIMIT):
        slide = self.model.books[book].slide
        assert slide is not None, f'{self.name}: book {book} has no slide to wait for'
        self.line(f'T {slide.feed} {slide.seq} {limit}')
        self.line(f'U {slide.feed} {slide.seq} {limit}')
        self.model.complete_slide(book)
        self.running.remove(slide)
        self.history(slide)
        if book in self.holding:
            self.fold_return(book)

    # The model applies the fold update of a waiting book when the case has waited for the
    # completion record, the latest point at which the wait can end. Its stamp is the newest
    # sequence of the feed, so the deltas are known only when no event of the feed came between
    # the book's last slot and the fold. The case then expects them and the book's final deltas,
    # and otherwise the book stays unknown until its next slot. The model's slots take the
    # folded levels at once, so it has computed these values already, and the update emits
    # nothing further.
    def fold_return(self, book):
        for record in self.model.fold_update(book, held=True):
            assert not record['emitted'], f'{self.name}: fold update of book {book} emits'
            self.allow(book, record['stamp'], [v for v in self.vlines if v['stamp'] == record['stamp']])
        if book not in self.passed:
            self.returned.add(book)
            self.settled = False
            # An event of the feed accepted within a few cycles of the completion record can
            # still give the fold its stamp, so the feed is left idle before the next one.
            self.idle(FOLD_GAP)

    def report(self, addr, limit, name):
        self.line(f'G {addr:x} {limit} {name}')

    def finish(self):
        assert not self.model.slides, f'{self.name}: slides left without a wait'
        return super().finish()


# TRAFFIC

class Orders:
    """Live orders of one book kept by the case, so a step costs no scan of the table."""

    def __init__(self, case, rng, book, instr, feed, first_id):
        self.case, self.rng, self.book, self.instr, self.feed = case, rng, book, instr, feed
        self.next_id = first_id
        self.ids = []
        self.where = {}

    def live(self, order_id):
        return self.case.model.table.lookup(self.book, order_id)

    def forget(self, order_id):
        slot = self.where.pop(order_id)
        last = self.ids.pop()
        if last != order_id:
            self.ids[slot] = last
            self.where[last] = slot

    def remember(self, order_id):
        if order_id not in self.where and self.live(order_id) is not None:
            self.where[order_id] = len(self.ids)
            self.ids.append(order_id)

    def add(self, side, price, qty=None, order_id=None, gap=1):
        if order_id is None:
            order_id = self.next_id
            self.next_id += 1
        qty = self.rng.randrange(1, 400) if qty is None else qty
        seq = self.case.add(self.instr, side, order_id, price, qty, feed=self.feed, gap=gap)
        self.remember(order_id)
        return order_id, seq

    def pick(self, test=None):
        for _ in range(40):
            order_id = self.rng.choice(self.ids)
            entry = self.live(order_id)
            if entry is not None and (test is None or test(entry)):
                return order_id, entry
        return None, None

    def modify(self, order_id, price, qty=None, gap=1):
        qty = self.rng.randrange(1, 400) if qty is None else qty
        return self.case.modify(self.instr, order_id, price, qty, feed=self.feed, gap=gap)

    def delete(self, order_id, gap=1):
        seq = self.case.delete(self.instr, order_id, feed=self.feed, gap=gap)
        if self.live(order_id) is None and order_id in self.where:
            self.forget(order_id)
        return seq

    def execute(self, order_id, qty, gap=1):
        seq = self.case.execute(self.instr, order_id, qty, feed=self.feed, gap=gap)
        if self.live(order_id) is None and order_id in self.where:
            self.forget(order_id)
        return seq


class Mix:
    """Random valid events on one book drawn from weights per kind, prices from a side's range."""

    def __init__(self, orders, ranges, weights):
        self.orders, self.ranges, self.weights = orders, ranges, weights
        self.rng = orders.rng

    def price(self, side):
        low, high = self.rng.choice(self.ranges[side])
        return self.rng.randrange(low, high)

    def step(self, gap=1):
        orders, rng = self.orders, self.rng
        kinds = list(self.weights)
        kind = rng.choices(kinds, [self.weights[k] for k in kinds])[0]
        if kind != 'add' and len(orders.ids) > 4:
            order_id, entry = orders.pick()
            if order_id is not None:
                side, price, qty = entry[3], entry[4], entry[5]
                if kind == 'resize':
                    return orders.modify(order_id, price, gap=gap)
                if kind == 'move':
                    return orders.modify(order_id, self.price(side), gap=gap)
                if kind == 'delete':
                    return orders.delete(order_id, gap=gap)
                if kind == 'execute':
                    return orders.execute(order_id, rng.randrange(1, qty + 1), gap=gap)
                if kind == 'readd':
                    orders.delete(order_id, gap=gap)
                    return orders.add(side, self.price(side), order_id=order_id, gap=gap)[1]
        side = rng.randrange(2)
        return orders.add(side, self.price(side), gap=gap)[1]


EVERY_KIND = {'add': 3, 'resize': 2, 'move': 2, 'delete': 1, 'execute': 1, 'readd': 1}


def fill(orders, side, low, high, count, gap=1):
    for _ in range(count):
        orders.add(side, orders.rng.randrange(low, high), gap=gap)


def chain_on(case, rng, feed, book, strikes, centre=None):
    centre = case.model.books[book].mid if centre is None else centre
    chain(case, feed, book, near_sources(rng, strikes, centre), unsub_filler(case, feed))


def slide_registers(case, books):
    case.read(SLIDE_STATUS, 0x1FFFF)
    case.read(SLIDE_CNT)
    case.read(IRQ_STATUS)
    case.read(BCMD_DONE)
    for book in books:
        case.read(book_cnt(book, 4))


# CASES

def case_slide_review_cross():
    case = SlideCase('slide_review_cross')
    rng = random.Random(2048)
    a, b = 0x5A0, 0x5A1
    bind(case, [(0, 0, a, 0), (0, 1, b, 0)])
    for instr in (a, b):
        case.add(instr, BID, 1, 4000, 10)
        case.add(instr, ASK, 2, 4090, 10)
        case.add(instr, BID, 3, 3990, 5)
        case.add(instr, ASK, 4, 4095, 5)
        case.add(instr, BID, 5, 100, 5)
    case.quiet()
    chain_on(case, rng, 0, 0, range(0, 16))
    chain_on(case, rng, 0, 1, range(16, 32))
    case.idle(400)

    case.note('slide up 2048, a bid at 4100 in the same slot')
    case.slide(0, 0, 2048)
    case.add(a, BID, 6, 4100, 7)
    case.add(a, BID, 7, 3000, 7)
    case.modify(a, 3, 3995, 5)
    case.idle(400)
    case.wait_slide(0)
    case.quiet()
    case.modify(a, 6, 4050, 7)
    case.idle(400)

    case.note('slide up 2048, a bid at 4100 in the next slot')
    case.slide(0, 1, 2048)
    case.add(0xDEAD, BID, 1, 1, 1)
    case.add(b, BID, 6, 4100, 7)
    case.add(b, ASK, 7, 4200, 3)
    case.idle(400)
    case.wait_slide(1)
    case.quiet()
    case.modify(b, 6, 4060, 7)
    case.idle(400)
    slide_registers(case, [0, 1])
    return case


def case_slide_refused():
    case = SlideCase('slide_refused')
    a, b, c, d = 0x5B0, 0x5B1, 0x5B2, 0x5B3
    top = (1 << 32) - NUM_TICKS
    bind(case, [(0, 0, a, 8192), (1, 1, b, 0), (0, 2, c, 64), (0, 3, d, top)])
    case.add(a, BID, 1, 9000, 5)
    case.add(a, BID, 2, 10000, 5)
    case.add(a, ASK, 3, 10010, 5)
    case.add(a, ASK, 4, 12000, 5)
    case.add(b, BID, 1, 500, 5, feed=1)
    case.add(c, BID, 1, 1000, 5)
    case.add(d, ASK, 1, top + 100, 5)
    case.quiet()

    def attempt(feed, book, shift, note):
        case.note(note)
        case.slide(feed, book, shift)
        case.add(0xDEAD, BID, 1, 1, 1, feed=feed)
        case.quiet()
        case.read(BCMD_DONE)
        case.read(book_cnt(book, 4))

    attempt(0, 5, 64, 'UNBOUND, book not bound')
    attempt(0, 1, 64, 'UNBOUND, book bound to another feed')
    attempt(0, 0, 0, 'SLIDE_ARG, shift 0')
    attempt(0, 0, 100, 'SLIDE_ARG, shift not a multiple of 64')
    attempt(0, 0, -4096, 'SLIDE_ARG, shift of 4096 ticks')
    attempt(0, 2, -128, 'SLIDE_ARG, base below 0')
    attempt(0, 3, 64, 'SLIDE_ARG, window above 2^32')
    attempt(0, 0, 2048, 'SLIDE_BEST, an ask below the new base')
    attempt(0, 0, -2304, 'SLIDE_BEST, a bid at the new top')
    case.delete(a, 3)
    case.delete(a, 4)
    case.add(a, ASK, 5, 12250, 5)
    attempt(0, 0, 2048, 'SLIDE_BEST, every bid below the new base')
    attempt(0, 0, -64, 'SLIDE_BEST, every ask at or above the new top')

    case.note('SLIDE_BUSY, then SLIDE_ARG before SLIDE_BUSY')
    case.delete(a, 5)
    case.add(a, ASK, 6, 10200, 5)
    seq = case.next_seq[0]
    case.slide(0, 0, 64, seq=seq)
    case.slide(0, 0, 128, seq=seq + 1)
    case.slide(0, 0, 0, seq=seq + 2)
    case.slide(0, 0, 64, seq=seq + 3)
    for n in range(4):
        case.add(a, BID, 0x10 + n, 9500 + n, 2)
    case.quiet()
    case.read(BCMD_DONE)
    case.read(book_cnt(0, 4))
    case.wait_slide(0)
    case.quiet()

    case.note('accepted again after completion')
    attempt(0, 0, -64, 'slide down by 64')
    case.wait_slide(0)
    case.quiet()
    slide_registers(case, [0, 1, 2, 3, 5])
    return case


def case_slide_up_down():
    case = SlideCase('slide_up_down')
    rng = random.Random(77)
    base = 16384
    a = 0x5C0
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 0x100)
    fill(orders, BID, base + 1000, base + 1500, 150)
    fill(orders, ASK, base + 1510, base + 2500, 150)
    fill(orders, ASK, base + 4096, base + 5200, 300)
    fill(orders, BID, base - 2000, base, 200)
    fill(orders, BID, base, base + 1000, 100)
    case.quiet()
    mix = Mix(orders, {BID: [(base + 900, base + 1500), (base - 2000, base)],
                       ASK: [(base + 1510, base + 2600), (base + 4000, base + 5200)]}, EVERY_KIND)

    case.note('up by 1024, bids not built')
    case.slide(0, 0, 1024)
    mix.step()
    case.rate_check(True)
    for _ in range(1500):
        mix.step()
    case.rate_check(False)
    case.wait_slide(0)
    case.quiet()

    case.note('asks below the window, down by 2048 with the ask side built')
    fill(orders, ASK, base - 500, base + 1024, 40)
    case.quiet()
    case.slide(0, 0, -2048)
    mix.step()
    case.backpressure(80, 80)
    for _ in range(1500):
        mix.step(gap=rng.choice([1, 1, 2, 3]))
    case.backpressure(100, 100)
    case.wait_slide(0)
    case.quiet()

    case.note('down by 64, crossed asks deleted, up by 64')
    case.slide(0, 0, -64)
    for _ in range(600):
        mix.step()
    case.wait_slide(0)
    case.quiet()
    for order_id in list(orders.ids):
        entry = orders.live(order_id)
        if entry[3] == ASK and entry[4] < base + 1510:
            orders.delete(order_id)
    case.slide(0, 0, 64)
    for _ in range(600):
        mix.step()
    case.wait_slide(0)
    case.quiet()
    slide_registers(case, [0])
    return case


def case_slide_queued():
    case = SlideCase('slide_queued')
    rng = random.Random(424)
    books = [(0, 0, 0x5D0, 8192), (1, 1, 0x5D1, 4096), (0, 2, 0x5D2, 0)]
    bind(case, books)
    mixes = []
    for feed, book, instr, base in books:
        orders = Orders(case, rng, book, instr, feed, (book + 1) << 32)
        fill(orders, BID, base + 1000, base + 2000, 100)
        fill(orders, ASK, base + 2010, base + 3000, 100)
        fill(orders, ASK, base + 4096, base + 6000, 500)
        mixes.append(Mix(orders, {BID: [(base + 1000, base + 2000)],
                                  ASK: [(base + 2010, base + 3000), (base + 4096, base + 6000)]}, EVERY_KIND))
    case.quiet()

    case.note('three slides, each queued behind the one before')
    seq = case.next_seq[0]
    case.slide(0, 0, 1024, seq=seq)
    case.slide(0, 2, 960, seq=seq + 2)
    case.slide(1, 1, 1024, seq=case.next_seq[1])
    case.rate_check(True)
    for _ in range(6000):
        rng.choice(mixes).step()
    case.rate_check(False)
    case.wait_slide(0)
    case.wait_slide(1, 2 * SLIDE_LIMIT)
    case.wait_slide(2, 3 * SLIDE_LIMIT)
    case.quiet()
    slide_registers(case, [0, 1, 2])
    return case


def case_slide_both_sides():
    case = SlideCase('slide_both_sides')
    rng = random.Random(1010)
    a = 0x5E0
    bind(case, [(0, 0, a, 0)])
    orders = Orders(case, rng, 0, a, 0, 0x1000)
    orders.add(BID, 3000, 10)
    orders.add(ASK, 3010, 10)
    case.quiet()
    chain_on(case, rng, 0, 0, range(0, 16), 9300)
    case.idle(400)
    orders.delete(orders.ids[1])
    fill(orders, BID, 2000, 3500, 100)
    fill(orders, BID, 4096, 4600, 300)
    fill(orders, ASK, 4700, 6000, 400)
    case.quiet()

    case.note('both sides built and folding, bids above the window and no ask inside it')
    case.slide(0, 0, 2048)
    mix = Mix(orders, {BID: [(2048, 4600)], ASK: [(4700, 6100)]}, EVERY_KIND)
    case.rate_check(True)
    for _ in range(2000):
        mix.step()
    case.rate_check(False)
    case.backpressure(70, 70)
    for _ in range(400):
        mix.step(gap=rng.choice([1, 2, 4]))
    case.backpressure(100, 100)
    case.wait_slide(0)
    case.quiet()
    for _ in range(200):
        mix.step()
    case.idle(400)
    slide_registers(case, [0])
    return case


def case_slide_clear_remove():
    case = SlideCase('slide_clear_remove')
    rng = random.Random(1212)
    a, b, b2 = 0x5F0, 0x5F1, 0x5F2
    bind(case, [(0, 0, a, 4096), (1, 1, b, 4096)])
    sets = []
    for feed, book, instr in ((0, 0, a), (1, 1, b)):
        orders = Orders(case, rng, book, instr, feed, 0x7000)
        fill(orders, BID, 5000, 6000, 200)
        fill(orders, ASK, 6010, 7000, 200)
        fill(orders, ASK, 8192, 10000, 2000)
        sets.append(orders)
    case.quiet()
    kept = [[(i, o.live(i)[3], o.live(i)[4], o.live(i)[5]) for i in o.ids] for o in sets]

    case.note('clear-book of book 0 during its walk, same IDs added again')
    case.slide(0, 0, 1024)
    case.slide(1, 1, 1024, seq=case.next_seq[1])
    sets[0].add(BID, 5500, 3)
    sets[1].add(BID, 5500, 3)
    case.idle(200)
    case.clear(a)
    for order_id, side, price, qty in kept[0][::3]:
        case.add(a, side, order_id, price, qty)
    case.idle(400)

    case.note('removal of book 1 during its slide, same book and IDs bound again')
    case.host.remove_instrument(1, 1, case.next_tag(), seq=case.next_seq[1])
    case.add(b, BID, 1, 1, 1, feed=1)
    case.host.add_instrument(1, 1, b2, 8192, case.next_tag(), seq=case.next_seq[1])
    case.add(b2, BID, 1, 1, 1, feed=1)
    for order_id, side, price, qty in kept[1][::3]:
        case.add(b2, side, order_id, price + 2048, qty, feed=1)
    case.quiet()

    case.note('slides of both books again')
    case.slide(0, 0, -1024)
    case.add(a, BID, 0x9000, 6100, 2)
    case.slide(1, 1, -1024, seq=case.next_seq[1])
    case.add(b2, BID, 0x9000, 8500, 2, feed=1)
    again = [x for x in kept[0][::3] if case.model.table.lookup(0, x[0])]
    for _ in range(300):
        order_id, side, price, qty = rng.choice(again)
        case.modify(a, order_id, price, rng.randrange(1, 100))
    case.wait_slide(0)
    case.wait_slide(1, 2 * SLIDE_LIMIT)
    case.quiet()
    slide_registers(case, [0, 1])
    read_book_registers(case, [0, 1], [0, 1])
    return case


def case_slide_edge_modify():
    case = SlideCase('slide_edge_modify')
    rng = random.Random(5151)
    base = 8192
    a = 0x600
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 0x100)
    shift = 1024
    old_top, new_base, new_top = base + NUM_TICKS, base + shift, base + NUM_TICKS + shift
    fill(orders, BID, new_base, base + 2000, 200)
    fill(orders, ASK, base + 2010, old_top, 200)
    edge = {}
    for name, side, price in (('old_bottom', BID, base), ('below', BID, base - 1), ('new_bottom', BID, new_base),
                              ('under_new', BID, new_base - 1), ('old_top', ASK, old_top - 1),
                              ('entering', ASK, old_top), ('new_top', ASK, new_top - 1),
                              ('above', ASK, new_top), ('bid_above', BID, old_top)):
        edge[name] = orders.add(side, price, 5)[0]
    case.quiet()

    case.note('slide in the slot of a modify across the old top')
    case.slide(0, 0, shift)
    orders.modify(edge['old_top'], old_top, 6)
    moves = [('entering', old_top - 1), ('old_top', new_top - 1), ('new_top', new_top), ('above', new_top - 1),
             ('new_bottom', new_base - 1), ('under_new', new_base), ('old_bottom', new_base), ('below', base),
             ('bid_above', old_top - 1), ('bid_above', old_top), ('entering', old_top)]
    case.rate_check(True)
    for round_number in range(60):
        for name, price in moves:
            orders.modify(edge[name], price + (round_number % 2), rng.randrange(1, 9), gap=rng.choice([0, 1]))
        case.idle(12)
        for _ in range(20):
            order_id, entry = orders.pick()
            orders.modify(order_id, entry[4] + rng.choice([-1, 1]), gap=1)
        if round_number % 10 == 9:
            case.idle(1000)
    case.rate_check(False)
    case.wait_slide(0)
    case.quiet()
    for name, price in moves:
        orders.modify(edge[name], price, 3)
    case.quiet()
    slide_registers(case, [0])
    return case


def case_slide_mixes():
    case = SlideCase('slide_mixes')
    rng = random.Random(3131)
    weights = [{'add': 1}, {'resize': 3, 'execute': 1}, {'move': 1}, {'delete': 1, 'add': 1, 'readd': 1},
               EVERY_KIND]
    books = [(book % 2, book, 0x610 + book, 4096 * (book + 1)) for book in range(len(weights))]
    bind(case, books)
    mixes = []
    for (feed, book, instr, base), weight in zip(books, weights):
        orders = Orders(case, rng, book, instr, feed, 0x10000)
        fill(orders, BID, base + 1000, base + 2000, 60)
        fill(orders, ASK, base + 2010, base + 3000, 60)
        fill(orders, ASK, base + 4096, base + 5500, 200)
        ranges = {BID: [(base + 1024, base + 2000)], ASK: [(base + 2010, base + 3000), (base + 4096, base + 5500)]}
        mixes.append(Mix(orders, ranges, weight))
    case.quiet()

    for feed, book, instr, base in books:
        case.note(f'slide of book {book} under mix {sorted(weights[book])}')
        case.slide(feed, book, 1024)
        case.rate_check(True)
        for _ in range(9000):
            mixes[book].step() if rng.random() < 0.8 else rng.choice(mixes).step()
        case.rate_check(False)
        case.wait_slide(book)
        case.quiet()
    slide_registers(case, range(len(books)))
    return case


def case_slide_guard():
    case = SlideCase('slide_guard')
    rng = random.Random(6262)
    base = 8192
    a = 0x620
    bind(case, [(0, 0, a, base)])
    orders = Orders(case, rng, 0, a, 0, 0x100)
    fill(orders, BID, base + 1100, base + 2000, 100)
    fill(orders, ASK, base + 2010, base + 3000, 100)
    fill(orders, ASK, base + 4096, base + 4296, 400)
    case.quiet()
    case.write(GUARD, 8)
    case.read(GUARD)

    case.note('every event a price-moving modify of an ask, guard at 8 slots')
    case.slide(0, 0, 1024)
    asks = [i for i in orders.ids if orders.live(i)[3] == ASK and orders.live(i)[4] < base + 3000]
    for step in range(12000):
        order_id = asks[step % len(asks)]
        price = orders.live(order_id)[4]
        orders.modify(order_id, base + 2010 + (price - base - 2009) % 990, gap=1)
    touched = len(case.model.books[0].slide.history)
    case.wait_slide(0)
    case.quiet()
    case.report(GUARD_CNT, touched, 'guard_slots')
    slide_registers(case, [0])
    return case


def case_slide_capacity():
    case = SlideCase('slide_capacity')
    rng = random.Random(65568)
    base = 8192
    a = 0x630
    bind(case, [(0, 0, a, base)])
    centre = base + 2800
    entering = (base + NUM_TICKS, base + NUM_TICKS + 2048)
    plan = [(BID, base + 2048, centre)] * 10000 + [(ASK, centre + 1, base + NUM_TICKS)] * 10000
    plan += [(ASK, entering[0], entering[1])] * 40000 + [(BID, base, base + 2048)] * 5568
    rng.shuffle(plan)
    ids = list(range(len(plan)))
    for order_id, (side, low, high) in zip(ids, plan):
        case.add(a, side, order_id, rng.randrange(low, high), rng.randrange(1, 1000))
    case.quiet()
    assert len(case.model.table.live) == 65568, len(case.model.table.live)

    case.note('slide up 2048 with 65,568 live orders, 40,000 of them entering')
    case.slide(0, 0, 2048)
    case.rate_check(True)
    case.modify(a, 0, case.model.table.lookup(0, 0)[4], 5)
    for step in range(70000):
        order_id = rng.randrange(len(ids))
        entry = case.model.table.lookup(0, order_id)
        roll = rng.random()
        if entry is None:
            side, low, high = plan[order_id]
            case.add(a, side, order_id, rng.randrange(low, high), rng.randrange(1, 1000))
        elif roll < 0.4:
            case.modify(a, order_id, entry[4], rng.randrange(1, 1000))
        elif roll < 0.6:
            side, low, high = plan[order_id]
            case.modify(a, order_id, rng.randrange(low, high), rng.randrange(1, 1000))
        elif roll < 0.8:
            case.execute(a, order_id, rng.randrange(1, entry[5] + 1))
        else:
            case.delete(a, order_id)
    case.rate_check(False)
    case.wait_slide(0)
    case.quiet()
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


def case_slide_subscription():
    case = SlideCase('slide_subscription')
    rng = random.Random(909)
    a = 0x640
    bind(case, [(0, 0, a, 4096), (1, 1, 0x641, 0)])
    orders = Orders(case, rng, 0, a, 0, 0x100)
    fill(orders, BID, 5000, 6000, 100)
    fill(orders, ASK, 6010, 7000, 100)
    fill(orders, ASK, 8192, 9000, 300)
    other = Orders(case, rng, 1, 0x641, 1, 0x100)
    fill(other, BID, 1000, 1100, 30)
    fill(other, ASK, 1101, 1200, 30)
    case.quiet()
    mix = Mix(orders, {BID: [(5000, 6000)], ASK: [(6010, 7000), (8192, 9000)]}, EVERY_KIND)
    side_mix = Mix(other, {BID: [(1000, 1100)], ASK: [(1101, 1200)]}, EVERY_KIND)

    case.note('instruments added and removed while book 0 slides')
    case.slide(0, 0, 1024)
    case.rate_check(True)
    for round_number in range(6):
        book = 5 + round_number % 3
        instr = 0x650 + round_number
        case.host.add_instrument(0, book, instr, 8192 * round_number, case.next_tag(), seq=case.next_seq[0] + 4)
        for _ in range(200):
            mix.step()
        for n in range(20):
            case.add(instr, n % 2, 0x40 + n, 8192 * round_number + 2000 + (n % 2) * 10 + n, 3)
            side_mix.step()
        for _ in range(200):
            mix.step()
        case.host.remove_instrument(0, book, case.next_tag(), seq=case.next_seq[0] + 4)
        for _ in range(100):
            mix.step()
            side_mix.step()
    case.host.remove_instrument(1, 1, case.next_tag(), seq=case.next_seq[1])
    side_mix.step()
    for _ in range(300):
        mix.step()
    case.rate_check(False)
    case.wait_slide(0)
    case.quiet()
    slide_registers(case, [0, 1, 5, 6, 7])
    case.read(0x020)
    return case


def case_slide_next_slot():
    case = SlideCase('slide_next_slot')
    base = 8192
    gaps = (1, 2, 3)
    shifts = (512, -512)
    books = list(range(12))

    # Bids above the top and asks below the base build the market side of either slide
    def layout(book, low):
        instr = 0x660 + book
        case.add(instr, BID, 1, low + 1808, 5)
        case.add(instr, ASK, 2, low + 1818, 5)
        case.add(instr, BID, 3, low + NUM_TICKS + 112, 5)
        case.add(instr, ASK, 4, low - 192, 5)
        case.quiet()

    def event_pair(book, gap):
        instr, low = 0x660 + book, case.model.books[book].base
        case.add(instr, BID, 5, low + 1803, 3)
        case.add(instr, BID, 6, low + 1804, 3, gap=gap)

    # The command FIFO of a feed holds four, so the books are bound four at a time
    for first in range(0, len(books), 4):
        bind(case, [(0, book, 0x660 + book, base) for book in books[first:first + 4]])
        for book in books[first:first + 4]:
            layout(book, base)

    scenarios = [(shift, gap) for shift in shifts for gap in gaps]
    for book, (shift, gap) in zip(books[:6], scenarios):
        case.note(f'slide by {shift} in the slot after an event slot, gap {gap}')
        case.slide(0, book, shift, seq=case.next_seq[0] + 1)
        event_pair(book, gap)
        case.wait_slide(book)
        case.quiet()

    for book, (shift, gap) in zip(books[6:], scenarios):
        instr, low = 0x660 + book, case.model.books[book].base
        case.note(f'slide by {shift} ended by a clear-book in the slot after an event slot, gap {gap}')
        case.slide(0, book, shift, seq=case.next_seq[0])
        case.add(instr, ASK, 7, low + 1830, 2)
        case.add(instr, BID, 8, low + 1802, 3)
        case.clear(instr, gap=gap)
        case.quiet()

    for book, (shift, gap) in zip(books[6:], scenarios):
        instr, low = 0x660 + book, case.model.books[book].base
        layout(book, low)
        case.note(f'slide by {shift} ended by a removal in the slot after an event slot, gap {gap}')
        seq = case.next_seq[0]
        case.slide(0, book, shift, seq=seq)
        case.host.remove_instrument(0, book, case.next_tag(), seq=seq + 2)
        case.add(instr, ASK, 7, low + 1830, 2)
        case.add(instr, BID, 8, low + 1802, 3)
        case.add(instr, BID, 9, low + 1801, 3, gap=gap)
        case.quiet()
    slide_registers(case, books)
    return case


SLIDE_CASES = [case_slide_review_cross, case_slide_refused, case_slide_up_down, case_slide_queued,
               case_slide_both_sides, case_slide_clear_remove, case_slide_edge_modify, case_slide_mixes,
               case_slide_guard, case_slide_capacity, case_slide_subscription, case_slide_next_slot]
