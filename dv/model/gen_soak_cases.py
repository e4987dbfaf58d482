import random

from gen_cases import SETTLE, chain, near_sources, same_set_ids, unsub_filler
from gen_slide_cases import SLIDE_LIMIT, Orders, SlideCase
from host import (BCMD_DONE, BCMD_SHIFT, BOUND, CTRL, GUARD, IRQ_ENABLE, IRQ_STATUS, PRM_STATE, PRM_STRIKE,
                  PRM_WRITE, SCMD_DONE, SCMD_TARGET, SLIDE_CNT, SLIDE_STATUS, STALE, STATUS, book_cnt, book_state,
                  feed_cnt)
from qlb_model import ASK, BCMD_DEPTH, BCMD_REMOVE, BCMD_SLIDE, BID, BLOCK_STRIKES, CLEAR, NUM_TICKS, SCMD_DEPTH

DRAIN = 100  # calm cycles after which an applied command has surely left its FIFO
YOUNG = 150  # calm cycles after its slot in which a slide cannot have completed
SLIDE_EVENTS = 3000  # events of traffic a slide gets before the case waits for it


# CASE WRITER WITH COMMAND ACCOUNTING

class SoakCase(SlideCase):
    def __init__(self, name, rng):
        super().__init__(name)
        self.rng = rng
        self.cycle = 0
        self.calm_since = 0
        self.last_quiet = 0
        self.applied = {(feed, kind): [] for feed in range(4) for kind in 'bs'}
        self.jump = [0] * 4
        self.events = 0
        self.slide_start = {}  # slide -> event count when accepted
        self.slide_limit = {}
        self.slide_cycle = {}
        self.counts = {}
        self.places = [45, 40, 13, 2]  # weights of prices at the best, deep, at a window edge and beyond it
        self.slot_gap = 1
        # Each feed counts in a range of its own, so stamps and latency sequences never collide.
        self.next_seq = [(feed << 32) + 1 for feed in range(4)]

    def bump(self, what, n=1):
        self.counts[what] = self.counts.get(what, 0) + n

    def pass_idle(self, cycles):
        self.cycle += cycles
        super().pass_idle(cycles)

    def quiet(self):
        super().quiet()
        self.last_quiet = self.cycle

    def backpressure(self, lvl, dlt):
        super().backpressure(lvl, dlt)
        self.calm_since = self.cycle if lvl == 100 and dlt == 100 else None

    def ev(self, etype, side, instr, order_id, price, qty, feed=0, gap=1, seq=None, latency=None):
        if seq is None and self.jump[feed]:
            seq = self.next_seq[feed] + self.jump[feed]
            self.jump[feed] = 0
        model = self.model
        # The gap must also drain a backlog in the input FIFO, because the slots follow the
        # issue rate and not the beats.
        if self.slot_gap > gap and self.ends_slide(feed, etype, instr, self.next_seq[feed] if seq is None else seq):
            gap = self.slot_gap
        before = len(model.bcmd[feed]), len(model.scmd[feed])
        running = set(self.running)
        self.cycle += 1
        seq = super().ev(etype, side, instr, order_id, price, qty, feed=feed, gap=gap, seq=seq, latency=latency)
        self.events += 1
        if len(model.bcmd[feed]) < before[0]:
            self.applied[(feed, 'b')].append(self.cycle)
            self.bump(f'book command status {model.bcmd_done >> 8 & 15}')
        if len(model.scmd[feed]) < before[1]:
            self.applied[(feed, 's')].append(self.cycle)
        for slide in self.running:
            if slide not in running:
                ahead = model.slides.index(slide)
                self.slide_start[slide] = self.events
                self.slide_cycle[slide] = self.cycle
                self.slide_limit[slide] = (ahead + 1) * SLIDE_LIMIT
                self.bump('slide up' if slide.shift > 0 else 'slide down')
                self.bump('slide queued' if ahead else 'slide alone')
        return seq

    def ends_slide(self, feed, etype, instr, seq):
        """The slot starts a slide, or ends one with a clear-book or a removal."""
        books = self.model.books
        head = self.model.bcmd[feed][0] if self.model.bcmd[feed] else None
        if head is not None and (head['immediate'] or head['seq'] <= seq):
            if head['kind'] == BCMD_SLIDE or head['kind'] == BCMD_REMOVE and books[head['book']].slide is not None:
                return True
        return etype == CLEAR and any(b.bound and b.feed == feed and b.instr == instr and b.slide is not None
                                      for b in books)

    # An immediate command could meet an event still in the pipeline, so every command is
    # named, and a FIFO is only pushed while the design cannot hold more entries than the model.
    def drained(self, cycle):
        if cycle <= self.last_quiet:
            return True
        return self.calm_since is not None and self.cycle - max(cycle, self.calm_since) >= DRAIN

    def outstanding(self, feed, kind):
        fifo = self.model.bcmd[feed] if kind == 'b' else self.model.scmd[feed]
        applied = self.applied[(feed, kind)]
        applied[:] = [c for c in applied if not self.drained(c)]
        return len(fifo) + len(applied)

    def book_command(self, feed, push, offset):
        if self.outstanding(feed, 'b') >= BCMD_DEPTH:
            return None
        last = self.model.bcmd_last[feed]
        seq = max(self.next_seq[feed] + offset, 0 if last is None else last + 1)
        assert push(seq) == 0
        return seq

    def sched_command(self, feed, push, offset):
        if self.outstanding(feed, 's') >= SCMD_DEPTH:
            return None
        last = self.model.scmd_last[feed]
        seq = max(self.next_seq[feed] + offset, 0 if last is None else last)
        assert push(seq) == 0
        return seq

    # The model completes a slide only when the case waits for it, so a clear-book or a removal
    # meets a slide of the model only while the design cannot have finished its build either.
    def certain(self, book):
        slide = self.model.books[book].slide
        if slide is None:
            return True
        start = self.slide_cycle[slide]
        return self.calm_since is not None and self.calm_since <= start and self.cycle - start < YOUNG

    def calm(self):
        if self.calm_since is None:
            self.backpressure(100, 100)
        self.idle(SETTLE)


# ONE BOOK OF TRADING

class Desk:
    def __init__(self, case, feed, book, instr, base, first_id):
        self.case, self.rng, self.feed, self.book, self.instr = case, case.rng, feed, book, instr
        self.centre = base + 2048
        self.orders = Orders(case, case.rng, book, instr, feed, first_id)

    @property
    def strikes(self):
        return self.case.model.books[self.book].chain

    @property
    def state(self):
        return self.case.model.books[self.book]

    def bound(self):
        state = self.state
        return state.bound and state.feed == self.feed and state.instr == self.instr

    def forget_all(self):
        self.orders.ids, self.orders.where = [], {}

    def drift(self):
        base = self.state.base
        step = self.rng.choice([-1, 1]) * (5 if self.rng.random() < 0.2 else 1)
        self.centre = min(max(self.centre + step, base + 700), base + NUM_TICKS - 700)

    def price(self, side, where):
        rng, state = self.rng, self.state
        base, top = state.base, state.base + NUM_TICKS
        sign = -1 if side == BID else 1
        if where == 'best':
            best, other = state.best(side), state.best(1 - side)
            if best is None:
                return self.centre + sign
            price = best + sign * rng.randint(-1, 2)
            if other is not None and (price - other) * sign <= 0 and rng.random() < 0.9:
                price = other + sign
            return max(price, 1)
        if where == 'deep':
            return max(self.centre + sign * (1 + int(rng.expovariate(1 / 40))), 1)
        if where == 'edge':
            return max(base + rng.randint(-3, 4), 1) if side == BID else top + rng.randint(-4, 3)
        return top + rng.randint(0, 40) if side == BID else max(base - rng.randint(1, 40), 1)

    def where(self):
        return self.rng.choices(['best', 'deep', 'edge', 'beyond'], self.case.places)[0]

    def at_best(self, side):
        best = self.state.best(side)
        found = []
        for order_id in self.orders.ids:
            entry = self.orders.live(order_id)
            if entry is not None and entry[3] == side and entry[4] == best:
                found.append((order_id, entry))
        return found

    def pick(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.5:
            found = self.at_best(rng.randrange(2))
            if found:
                return rng.choice(found)
        if roll < 0.65:
            base = self.state.base
            order_id, entry = self.orders.pick(lambda e: min(abs(e[4] - base), abs(e[4] - base - NUM_TICKS)) < 8)
            if order_id is not None:
                return order_id, entry
        return self.orders.pick()

    def step(self, gap=1):
        rng, orders = self.rng, self.orders
        if rng.random() < 0.05:
            self.drift()
        count = len(orders.ids)
        weights = {'add': 6 if count < 60 else 1 if count > 300 else 3, 'resize': 2, 'move': 2,
                   'delete': 3 if count > 300 else 2, 'execute': 1.5, 'cross': 0.3, 'repeat': 0.05,
                   'collide': 0.01}
        kind = rng.choices(list(weights), list(weights.values()))[0]
        if kind != 'add' and count > 4:
            if kind == 'cross' and self.cross(gap):
                return
            if kind == 'repeat' and self.repeat():
                return
            if kind == 'collide':
                self.collide()
                return
            order_id, entry = self.pick()
            if order_id is not None:
                side, price, qty = entry[3], entry[4], entry[5]
                if kind == 'resize':
                    orders.modify(order_id, price, gap=gap)
                elif kind == 'move':
                    orders.modify(order_id, self.price(side, self.where()), gap=gap)
                elif kind == 'delete':
                    orders.delete(order_id, gap=gap)
                else:
                    orders.execute(order_id, rng.randrange(1, qty + 1), gap=gap)
                return
        side = rng.randrange(2)
        orders.add(side, self.price(side, self.where()), gap=gap)

    def repeat(self):
        """Back-to-back events on one order at a best level, which the order table must forward."""
        rng, orders = self.rng, self.orders
        found = self.at_best(rng.randrange(2))
        if not found:
            return False
        order_id, entry = rng.choice(found)
        side = entry[3]
        orders.modify(order_id, entry[4], gap=0)
        orders.modify(order_id, self.price(side, 'best'), gap=0)
        entry = orders.live(order_id)
        if entry is not None:
            orders.execute(order_id, rng.randrange(1, entry[5] + 1), gap=0)
        if orders.live(order_id) is not None:
            orders.delete(order_id, gap=0)
        orders.add(side, self.price(side, 'best'), order_id=order_id, gap=0)
        self.case.idle(8)
        self.case.bump('repeat')
        return True

    def collide(self):
        """Adds that share both candidate sets, so they fill both sets and reach the CAM, then
        changes to them back to back."""
        rng, orders = self.rng, self.orders
        ids = same_set_ids(10, orders.next_id)
        orders.next_id += 1
        for order_id in ids:
            side = rng.randrange(2)
            orders.add(side, self.price(side, 'deep'), order_id=order_id, gap=0 if rng.random() < 0.5 else 1)
        self.case.idle(12)
        for order_id in rng.sample(ids, len(ids)):
            entry = orders.live(order_id)
            if entry is None:
                continue
            if rng.random() < 0.5:
                orders.delete(order_id, gap=1)
            else:
                orders.modify(order_id, self.price(entry[3], 'best'), gap=1)
        self.case.bump('collide')

    def cross(self, gap):
        """Deletes the only order of a best level and, back to back, moves another order of the
        side across the old best."""
        side = self.rng.randrange(2)
        found = self.at_best(side)
        if len(found) != 1 or found[0][1][4] is None:
            return False
        old = found[0][1][4]
        others = [(i, e) for i, e in ((i, self.orders.live(i)) for i in self.orders.ids)
                  if e is not None and e[3] == side and e[4] != old]
        if not others:
            return False
        sign = 1 if side == BID else -1
        other_best = self.state.best(1 - side)
        price = old + sign
        if other_best is not None and (other_best - price) * sign <= 0:
            return False
        self.orders.delete(found[0][0], gap=gap)
        self.orders.modify(self.rng.choice(others)[0], price, gap=0)
        self.case.idle(2)
        self.case.bump('cross')
        return True


# TRADING DAY

class Day:
    def __init__(self, case, desks, pool, weights):
        self.case, self.rng = case, case.rng
        self.desks = desks
        self.pool = list(pool)  # strikes never named by an add, so a first result cannot repeat
        self.weights = weights
        self.instr_next = 0x7A0
        self.end_soon = []  # desks whose next slide is ended by a clear-book or removal
        self.slide_events = SLIDE_EVENTS
        self.left = 0  # steps left in the current run of traffic
        self.slides = 3  # slide attempts placed in every long run of traffic
        self.end_rate = 0.3  # share of slides that a clear-book or removal ends early
        self.running = 1  # slides that may run to completion at once
        self.readd = {}  # removed desk -> event count at which it is bound again
        self.resync_rate = 0.4

    def sources(self, desk, strikes):
        return near_sources(self.rng, strikes, 2 * desk.centre)

    # TRAFFIC

    def trade(self, steps, exclude=()):
        case, rng = self.case, self.rng
        names = [n for n in self.weights if n not in exclude]
        planned = {}
        if 'slide' in names and steps > self.slide_events:
            planned = {rng.randrange(steps - self.slide_events): self.slide for _ in range(self.slides)}
        if 'pressure' in names and steps > 1000:
            planned[rng.randrange(steps // 2)] = self.pressure
        for step in range(steps):
            self.left = steps - step
            if step in planned:
                planned[step]()
            if 'calm' not in exclude and step % 2000 == 1999:
                self.calm()
            if rng.random() < 0.012:
                action = rng.choices(names, [self.weights[n] for n in names])[0]
                getattr(self, action)()
            self.stroll()
            self.cut()
            for desk, due in list(self.readd.items()):
                if case.events >= due or self.left < 200:
                    del self.readd[desk]
                    self.rebind(desk)
            # Unbound books still get a few events, which are dropped as UNSUB but carry their feed's commands.
            rng.choices(self.desks, [4 if d.bound() else 1 for d in self.desks])[0].step(gap=1)

    def stroll(self):
        """Waits for every slide that has had its traffic, oldest first."""
        for slide in list(self.case.model.slides):
            if self.case.events - self.case.slide_start[slide] < self.slide_events:
                break
            self.case.wait_slide(slide.book, self.case.slide_limit[slide])
            self.case.bump('slide waited')

    def cut(self):
        case = self.case
        for desk in list(self.end_soon):
            slide = desk.state.slide
            if slide is None and not any(c['book'] == desk.book for c in case.model.bcmd[desk.feed]):
                self.end_soon.remove(desk)
            elif slide is not None and not case.certain(desk.book):
                self.end_soon.remove(desk)
            elif slide is not None and self.rng.random() < 0.1:
                self.end_soon.remove(desk)
                if case.counts.get('clear in slide', 0) <= case.counts.get('remove in slide', 0):
                    self.clear(desk)
                else:
                    self.rebind(desk)

    # BOOK COMMANDS

    def slide(self):
        """A slide named a few slots on, when enough traffic is left for it to complete under load."""
        case, rng = self.case, self.rng
        ending = rng.random() < self.end_rate
        if not ending and (self.left < self.slide_events or len(case.model.slides) >= self.running):
            return
        desks = [d for d in self.desks if d.bound() and d.state.slide is None
                 and not any(c['book'] == d.book for c in case.model.bcmd[d.feed])]
        if not desks:
            return
        desk = rng.choice(desks)
        base = desk.state.base
        room_up = (desk.centre - 400 - base) // 64
        room_down = (base + NUM_TICKS - desk.centre - 400) // 64
        up = [64 * k for k in range(1, min(room_up, 16) + 1)]
        down = [-64 * k for k in range(1, min(room_down, 16, base // 64) + 1)]
        choices = up + down
        if not choices:
            return
        # Directions take turns where the book has room for both.
        prefer = up if case.counts.get('pushed up', 0) <= case.counts.get('pushed down', 0) else down
        shift = rng.choice(prefer or choices)
        case.bump('pushed up' if shift > 0 else 'pushed down')
        seq = case.book_command(desk.feed, lambda s: case.slide(desk.feed, desk.book, shift, seq=s), rng.randint(1, 8))
        if seq is None:
            return
        case.bump('slide pushed')
        if ending:
            self.end_soon.append(desk)
        if rng.random() < 0.4:
            # A second slide named a few slots later meets the first while its walk has hardly started.
            again = rng.choice(choices)
            if case.book_command(desk.feed, lambda s: case.slide(desk.feed, desk.book, again, seq=s),
                                 rng.randint(1, 30)) is not None:
                case.bump('slide twice')

    def gap(self):
        case, rng = self.case, self.rng
        feed = rng.choice(sorted({d.feed for d in self.desks}))
        jump = case.jump[feed] = rng.randint(1, 40)
        case.bump('gap')
        for desk in self.desks:
            if desk.feed == feed and desk.bound() and rng.random() < 0.7:
                case.book_command(feed, lambda s: case.host.stale_clear(feed, desk.book, case.next_tag(), seq=s),
                                  jump + rng.randint(2, 60))

    def old(self):
        case, rng = self.case, self.rng
        desk = rng.choice(self.desks)
        seq = case.next_seq[desk.feed] - rng.randint(1, 30)
        if case.model.expected[desk.feed] is None or case.jump[desk.feed] or seq <= desk.feed << 32:
            return
        case.add(desk.instr, rng.randrange(2), 0xBAD, desk.centre, 5, feed=desk.feed, seq=seq)
        case.bump('old')

    def unsub(self):
        desk = self.rng.choice(self.desks)
        self.case.add(0xDEAD, BID, 0x77, desk.centre, 3, feed=desk.feed)
        self.case.bump('unsub')

    def error(self):
        case, rng = self.case, self.rng
        desk = rng.choice([d for d in self.desks if d.bound()] or self.desks)
        orders = desk.orders
        order_id, entry = orders.pick() if orders.ids else (None, None)
        if order_id is None:
            return
        kind = rng.choice(['double delete', 'dup add', 'zero add', 'zero modify', 'over execute'])
        if kind == 'double delete':
            orders.delete(order_id)
            orders.delete(order_id)
        elif kind == 'dup add':
            case.add(desk.instr, entry[3], order_id, entry[4], 7, feed=desk.feed)
        elif kind == 'zero add':
            case.add(desk.instr, BID, orders.next_id, desk.centre, 0, feed=desk.feed)
            orders.next_id += 1
        elif kind == 'zero modify':
            orders.modify(order_id, entry[4], qty=0)
        else:
            orders.execute(order_id, entry[5] + rng.randint(1, 5))
        case.bump('error')
        if rng.random() < 0.7 or not case.certain(desk.book):
            case.book_command(desk.feed, lambda s: case.host.stale_clear(desk.feed, desk.book, case.next_tag(),
                                                                         seq=s), rng.randint(3, 80))
        else:
            case.clear(desk.instr, feed=desk.feed)
            desk.forget_all()
            case.bump('clear')

    def clear(self, desk=None):
        desks = [d for d in self.desks if d.bound() and self.case.certain(d.book)]
        if desk is None and not desks:
            return
        desk = desk or self.rng.choice(desks)
        if desk.state.slide is not None:
            self.case.bump('clear in slide')
        self.case.clear(desk.instr, feed=desk.feed)
        desk.forget_all()
        self.case.bump('clear')

    def rebind(self, desk=None):
        """Removes a trading instrument, or binds it again under a new instrument and base."""
        case, rng = self.case, self.rng
        desk = desk or rng.choice(self.desks)
        if desk.bound():
            if not case.certain(desk.book):
                return
            if desk.state.slide is not None:
                case.bump('remove in slide')
            seq = case.book_command(desk.feed, lambda s: case.host.remove_instrument(desk.feed, desk.book,
                                                                                     case.next_tag(), seq=s),
                                    rng.randint(1, 4))
            if seq is not None:
                case.bump('remove')
                self.readd[desk] = case.events + rng.randint(300, 2000)
            return
        if desk.state.bound or any(c['book'] == desk.book for c in case.model.bcmd[desk.feed]):
            return
        self.instr_next += 1
        instr, base = self.instr_next, 64 * rng.randint(0, 300)
        seq = case.book_command(desk.feed, lambda s: case.host.add_instrument(desk.feed, desk.book, instr, base,
                                                                              case.next_tag(), seq=s),
                                rng.randint(1, 10))
        if seq is not None:
            desk.instr = desk.orders.instr = instr
            desk.centre = base + 2048
            desk.forget_all()
            case.bump('rebind')

    # SCHED COMMANDS AND PARAMETERS

    def settled(self, desk):
        return self.case.calm_since is not None and self.case.outstanding(desk.feed, 's') == 0

    def swap(self):
        case, rng = self.case, self.rng
        desks = [d for d in self.desks if d.strikes and self.settled(d)]
        if not desks:
            return
        desk = rng.choice(desks)
        shadow = desk.state.bank ^ 1
        for k in rng.sample(sorted(desk.strikes), min(8, len(desk.strikes))):
            strike, sigma, expiry, rate = case.model.strikes[k].source[desk.state.bank]
            assert case.host.stage(k, shadow, (strike, sigma * rng.uniform(0.7, 1.4), expiry, rate)) == 0
        if case.sched_command(desk.feed, lambda s: case.host.bank_swap(desk.feed, desk.book, case.next_tag(), seq=s),
                              rng.randint(1, 6)) is None:
            return
        case.bump('swap')
        self.trade_plain(12)
        case.idle(DRAIN)
        k = rng.choice(sorted(desk.strikes))
        case.write(PRM_STRIKE, k | desk.state.bank << 16)
        assert case.write(PRM_WRITE, 3) == 2
        case.bump('refused write')

    def trade_plain(self, steps):
        for _ in range(steps):
            self.rng.choice([d for d in self.desks if d.bound()] or self.desks).step(gap=1)

    def strike_add(self):
        case, rng = self.case, self.rng
        desks = [d for d in self.desks if d.strikes and self.settled(d)]
        if not desks or len(self.pool) < 8:
            return
        desk = rng.choice(desks)
        owner = case.model.block_owner
        mine = [k for k in self.pool if owner[k // BLOCK_STRIKES] == desk.book]
        taken = [k for k in self.pool if owner[k // BLOCK_STRIKES] not in (None, desk.book)]
        free = [k for k in self.pool if owner[k // BLOCK_STRIKES] is None]
        roll = rng.random()
        if taken and roll < 0.3:
            self.stage_add(desk, [rng.choice(taken)], None)
            case.bump('owner refused')
        elif mine and roll < 0.6:
            self.stage_add(desk, [rng.choice(mine)], None)
        elif free:
            block = rng.choice(free) // BLOCK_STRIKES
            members = [k for k in self.pool if k // BLOCK_STRIKES == block]
            self.stage_add(desk, rng.sample(members, min(len(members), rng.randint(2, 6))), block)

    def stage_add(self, desk, members, block):
        case, rng = self.case, self.rng
        for k, source in self.sources(desk, members).items():
            assert case.host.stage(k, 0, source) == 0
            assert case.host.stage(k, 1, source) == 0
        if block is None:
            push = lambda s: case.host.add_strike(desk.feed, desk.book, members[0], case.next_tag(), seq=s)
        else:
            mask = sum(1 << (k % BLOCK_STRIKES) for k in members)
            push = lambda s: case.host.add_block(desk.feed, desk.book, block, mask, case.next_tag(), seq=s)
        if case.sched_command(desk.feed, push, rng.randint(1, 6)) is not None:
            self.pool = [k for k in self.pool if k not in members]
            case.bump('strike add')

    def strike_remove(self):
        case, rng = self.case, self.rng
        desks = [d for d in self.desks if len(d.strikes) > 8 and self.settled(d)]
        if not desks:
            return
        desk = rng.choice(desks)
        k = rng.choice(sorted(desk.strikes))
        block = k // BLOCK_STRIKES
        members = {s for s in desk.strikes if s // BLOCK_STRIKES == block}
        if rng.random() < 0.3 and len(desk.strikes) - len(members) >= 8:
            if case.sched_command(desk.feed, lambda s: case.host.remove_block(desk.feed, desk.book, block,
                                                                              case.next_tag(), seq=s),
                                  rng.randint(1, 6)) is not None:
                case.bump('block remove')
            return
        if case.sched_command(desk.feed, lambda s: case.host.remove_strike(desk.feed, desk.book, k, case.next_tag(),
                                                                           seq=s), rng.randint(1, 6)) is not None:
            case.bump('strike remove')

    # BACKPRESSURE AND REGISTERS

    def pressure(self):
        case, rng = self.case, self.rng
        case.rate_check(False)
        case.backpressure(rng.choice([40, 60, 85, 100]), rng.choice([30, 60, 90]))
        self.trade(rng.randint(150, 500), exclude=('pressure', 'calm'))
        case.backpressure(100, 100)
        case.idle(200)
        case.rate_check(True)
        case.bump('pressure')

    def glance(self):
        """Registers whose value no event in flight can change."""
        case = self.case
        for addr in (0x000, 0x004, 0x008, GUARD, IRQ_ENABLE, BCMD_SHIFT, SCMD_TARGET, PRM_STRIKE):
            case.read(addr)
        case.bump('glance')

    def calm(self):
        case, rng = self.case, self.rng
        case.rate_check(False)
        case.calm()
        for desk in self.desks:
            case.read(book_state(desk.book))
            for code in range(5):
                case.read(book_cnt(desk.book, code))
        for feed in sorted({d.feed for d in self.desks}):
            for code in range(4):
                case.read(feed_cnt(feed, code))
        for addr in (STALE, BOUND, STATUS, BCMD_DONE, SCMD_DONE):
            case.read(addr)
        k = rng.choice(sorted(set().union(*(d.strikes for d in self.desks)) | set(self.pool[:1])))
        case.write(PRM_STRIKE, k)
        # The interface note gives the owner fields only for an owned block.
        case.read(PRM_STATE, 0xFFFFFFFF if case.model.block_owner[k // BLOCK_STRIKES] is not None else 0xFFFFFE0F)
        if not case.model.slides:
            case.read(SLIDE_STATUS, 0x1FFFF)
            case.read(SLIDE_CNT)
            case.read(IRQ_STATUS)
            case.write(IRQ_STATUS, 0x1FF)
            case.read(IRQ_STATUS)
        self.latency()
        for desk in self.desks:
            if desk.bound() and desk.state.stale:
                case.book_command(desk.feed, lambda s: case.host.stale_clear(desk.feed, desk.book, case.next_tag(),
                                                                             seq=s), rng.randint(1, 20))
        if rng.random() < 0.3 and not case.model.slides:
            case.write(CTRL, 0x100)
            case.bump('counter clear')
        if rng.random() < self.resync_rate:
            self.resync()
        case.rate_check(True)
        case.bump('calm')

    def resync(self):
        """A feed restarts at a higher sequence after RESYNC, which sets a baseline and no gap."""
        case, rng = self.case, self.rng
        feed = rng.choice(sorted({d.feed for d in self.desks}))
        case.write(CTRL, 1 << feed)
        case.jump[feed] = rng.randint(100, 5000)
        case.bump('resync')

    def latency(self):
        case = self.case
        desks = [d for d in self.desks if d.strikes and d.bound() and d.state.computing() and d.state.slide is None
                 and d.book not in case.holding]
        if not desks:
            return
        desk = self.rng.choice(desks)
        bid, ask = desk.state.best(BID), desk.state.best(ASK)
        if ask - bid < 2:
            return
        desk.orders.add(BID, ask - 1, 3)
        record = case.pending.get(desk.book)
        # Only a refresh in which every strike changes has its first delta in the first dispatch.
        if not record or not record.get('exact') or set(record['emitted']) != desk.state.chain:
            case.idle(SETTLE)
            return
        even = len([k for k in desk.state.chain if k % 2 == 0])
        if max(even, len(desk.state.chain) - even) > 128:
            case.idle(SETTLE)
            return
        # The interface note bounds only the 256-strike chain of 128 even and 128 odd strikes.
        # A chain spread over sparse blocks may take longer than its parity count suggests.
        record['latency'] = True
        case.line(f'L {record["stamp"]} 40 170')
        case.idle(SETTLE)
        case.bump('latency')

    # CLOSE

    def close(self):
        case = self.case
        case.rate_check(False)
        for feed in range(4):
            while case.model.bcmd[feed] or case.model.scmd[feed]:
                unsub_filler(case, feed)()
        for slide in list(case.model.slides):
            case.wait_slide(slide.book, case.slide_limit[slide])
            case.bump('slide waited')
        case.quiet()
        self.calm()
        case.quiet()


# CASES

def open_day(name, seed, layout, chains, pool, weights, places=None, slot_gap=40):
    """layout holds (feed, book, instr, base), chains the strikes of some books."""
    rng = random.Random(seed)
    case = SoakCase(name, rng)
    case.slot_gap = slot_gap
    if places:
        case.places = places
    case.write(IRQ_ENABLE, 0x1FF)
    desks = [Desk(case, feed, book, instr, base, (book + 1) << 36) for feed, book, instr, base in layout]
    for feed, book, instr, base in layout:
        case.host.add_instrument(feed, book, instr, base, case.next_tag(), seq=case.next_seq[feed])
        unsub_filler(case, feed)()
    for desk in desks:
        for _ in range(60):
            desk.step()
    case.quiet()
    by_book = {d.book: d for d in desks}
    for book, strikes in chains.items():
        desk = by_book[book]
        chain(case, desk.feed, book, near_sources(rng, strikes, desk.state.mid or 2 * desk.centre),
              unsub_filler(case, desk.feed))
    day = Day(case, desks, pool, weights)
    case.idle(SETTLE)
    case.rate_check(True)
    return case, day


def close_day(case, day, needed):
    day.close()
    missing = [what for what in needed if not case.counts.get(what)]
    assert not missing, f'{case.name}: seed gives no {missing}, counts {case.counts}'
    return case


EVERY_ACTION = {'slide': 3, 'gap': 1, 'old': 1, 'unsub': 1, 'error': 1, 'clear': 0.5, 'rebind': 0.7, 'swap': 1.5,
                'strike_add': 1.5, 'strike_remove': 1, 'pressure': 0.7, 'glance': 1, 'calm': 0.6}
SLIDE_HEAVY = {'slide': 8, 'gap': 0.3, 'old': 0.3, 'unsub': 0.5, 'error': 0.3, 'clear': 0.8, 'rebind': 0.8,
               'swap': 0.5, 'strike_add': 0.3, 'strike_remove': 0.3, 'pressure': 0.6, 'glance': 0.5, 'calm': 0.4}
RECONFIG_HEAVY = {'slide': 1, 'gap': 1.5, 'old': 1, 'unsub': 1, 'error': 1.5, 'clear': 0.3, 'rebind': 0.3,
                  'swap': 3, 'strike_add': 3, 'strike_remove': 2, 'pressure': 1.5, 'glance': 0.5, 'calm': 1}
FEED_HEAVY = {'slide': 1, 'gap': 2, 'old': 2, 'unsub': 2, 'error': 1, 'clear': 1, 'rebind': 1.5, 'swap': 1,
              'strike_add': 1, 'strike_remove': 0.5, 'pressure': 1, 'glance': 1, 'calm': 1.2}


def case_soak_day():
    layout = [(0, 0, 0x700, 8192), (0, 1, 0x701, 0), (1, 2, 0x702, 20480), (1, 3, 0x703, 4096),
              (2, 4, 0x704, 65536)]
    case, day = open_day('soak_day', 80211, layout, {0: range(0, 32), 2: range(32, 48), 4: range(64, 80)},
                         range(256, 384), EVERY_ACTION)
    day.slide_events = 3500
    day.trade(5000)
    return close_day(case, day, ['slide up', 'slide down', 'swap', 'strike add', 'strike remove', 'gap',
                                 'pressure'])


def case_soak_slides():
    layout = [(0, 0, 0x710, 16384), (0, 1, 0x711, 4096), (1, 2, 0x712, 40960), (1, 3, 0x713, 8192)]
    case, day = open_day('soak_slides', 31337, layout, {0: range(0, 32), 3: range(32, 48)}, range(256, 320),
                         SLIDE_HEAVY, [35, 30, 30, 5], slot_gap=1)
    day.slides, day.end_rate, day.running = 8, 0.6, 2
    day.trade(5000)
    return close_day(case, day, ['slide up', 'slide down', 'slide queued', 'slide twice', 'book command status 4',
                                 'clear in slide', 'remove in slide'])


def case_soak_reconfig():
    layout = [(0, 0, 0x720, 8192), (0, 1, 0x721, 12288), (1, 2, 0x722, 4096)]
    case, day = open_day('soak_reconfig', 2718, layout, {0: range(0, 32), 1: range(64, 96), 2: range(128, 160)},
                         range(512, 768), RECONFIG_HEAVY)
    day.trade(4000)
    return close_day(case, day, ['swap', 'strike add', 'strike remove', 'owner refused', 'gap', 'error', 'pressure',
                                 'latency'])


def case_soak_feeds():
    layout = [(feed, 2 * feed + n, 0x730 + 2 * feed + n, 4096 * (2 * feed + n)) for feed in range(4)
              for n in range(2)]
    case, day = open_day('soak_feeds', 16180, layout, {0: range(0, 16), 3: range(16, 32), 4: range(32, 48),
                                                       7: range(48, 64)}, range(256, 320), FEED_HEAVY)
    day.resync_rate = 0.8
    day.trade(3500)
    return close_day(case, day, ['gap', 'old', 'unsub', 'resync', 'rebind', 'remove', 'slide up'])


SOAK_CASES = [case_soak_day, case_soak_slides, case_soak_reconfig, case_soak_feeds]
