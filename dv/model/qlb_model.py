import math
import os

# SIZES
# QLB_SIZE picks the build the model stands for, with the numbers of the matching
# branch of qlb_pkg (reduced is QLB_REDUCED).
SIZES = {  # books, ticks, sets per half, CAM entries, strikes, strikes per block
    'full': (16, 4096, 8192, 32, 4096, 16),
    'reduced': (2, 256, 8, 4, 64, 4),
}
QLB_SIZE = os.environ.get('QLB_SIZE', 'full')
if QLB_SIZE not in SIZES:
    raise SystemExit(f'QLB_SIZE={QLB_SIZE} is not one of {", ".join(SIZES)}')
NUM_BOOKS, NUM_TICKS, HALF_SETS, CAM_DEPTH, NUM_STRIKES, BLOCK_STRIKES = SIZES[QLB_SIZE]
NUM_FEEDS = 4
NUM_WAYS = 4
BCMD_DEPTH = 4
SCMD_DEPTH = 8
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1

ADD, MODIFY, DELETE, EXECUTE, CLEAR = range(5)
BID, ASK = 0, 1

REC_NONE, REC_LEVEL, REC_CLEAR, REC_CMD, REC_SNAPSHOT, REC_SLIDE = range(6)
ST_OK, ST_BOUND, ST_UNBOUND, ST_SLIDE_BEST, ST_SLIDE_BUSY, ST_SLIDE_ARG, ST_OWNER = range(7)

BCMD_ADD, BCMD_REMOVE, BCMD_SLIDE, BCMD_STALE_CLEAR = range(4)
SCMD_SWAP, SCMD_ADD, SCMD_REMOVE, SCMD_ADD_BLOCK, SCMD_REMOVE_BLOCK = range(5)

FEED_GAP, FEED_OLD, FEED_UNSUB, FEED_BAD_TYPE = range(4)
BOOK_UNKNOWN, BOOK_DUP_ADD, BOOK_FULL, BOOK_QTY, BOOK_CMD_REJ = range(5)

IRQ_STALE, IRQ_GAP, IRQ_OLD, IRQ_UNSUB, IRQ_ORDER, IRQ_CMD_REJECT, IRQ_BCMD_DONE, IRQ_SCMD_DONE, \
    IRQ_SLIDE_DONE = range(9)

FLAG_STALE, FLAG_BID_EMPTY, FLAG_ASK_EMPTY, FLAG_LOCKED, FLAG_CROSSED, FLAG_BID_WINDOW, FLAG_ASK_WINDOW = range(7)
GUARD_RESET = 16


# HASH FOLDS

def rotl13(value, amount):
    amount %= 13
    return ((value << amount) | (value >> (13 - amount))) & 0x1FFF


def chunks(order_id):
    return [(order_id >> (13 * k)) & 0x1FFF for k in range(4)] + [(order_id >> 52) & 0xFFF]


def fold0(order_id):
    c = chunks(order_id)
    return c[0] ^ c[1] ^ c[2] ^ c[3] ^ c[4]


def fold1(order_id):
    c = chunks(order_id)
    return (rotl13(c[0], 7) ^ rotl13(c[1], 2) ^ rotl13(c[2], 11)
            ^ rotl13(c[3], 5) ^ rotl13(c[4], 9))


# FIXED-POINT DELTA

LN_TABLE = [round(math.log(1 + k / 1024) * 2**26) for k in range(1025)]
CDF_TABLE = [round(0.5 * math.erfc(-(3 * k / 128) / math.sqrt(2)) * 2**20) for k in range(257)]


def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def ln_s(mid):
    e = mid.bit_length() - 1
    n = mid << (32 - e)
    i = (n >> 22) & 0x3FF
    f = n & 0x3FFFFF
    return e * LN_TABLE[1024] + LN_TABLE[i] + (((LN_TABLE[i + 1] - LN_TABLE[i]) * f) >> 22)


def d1_fixed(ln_spot, prm):
    ln_k, mantissa, shift, c = prm
    diff = sat32(ln_spot - ln_k)
    q = sat32((diff * mantissa) >> (shift + 5))
    return sat32(q + c)


def call_of_d1(d1):
    a = min(abs(d1), (1 << 31) - 1)
    if a >= 1 << 29:
        p = 1 << 20
    else:
        j = a >> 21
        g = (a >> 5) & 0xFFFF
        p = CDF_TABLE[j] + (((CDF_TABLE[j + 1] - CDF_TABLE[j]) * g) >> 16)
    n = p if d1 >= 0 else (1 << 20) - p
    return min(32767, (n + 16) >> 5)


def call_delta(ln_spot, prm):
    return call_of_d1(d1_fixed(ln_spot, prm))


def rail_of(call):
    return 1 if call == 0 else 2 if call == 32767 else 0


# ORDER TABLE

class OrderTable:
    def __init__(self, half_sets=HALF_SETS, cam_depth=CAM_DEPTH):
        self.half_sets = half_sets
        self.sets = [[[None] * NUM_WAYS for _ in range(half_sets)] for _ in range(2)]
        self.cam = [None] * cam_depth
        self.live = {}  # (book, id) -> [half or 'cam', set, way, side, price, qty]

    def candidates(self, order_id):
        mask = self.half_sets - 1
        return fold0(order_id) & mask, fold1(order_id) & mask

    def free(self, entry, epochs):
        return entry is None or entry[1] != epochs[entry[0]]

    def lookup(self, book, order_id):
        return self.live.get((book, order_id))

    def insert(self, book, order_id, epoch, epochs, side, price, qty):
        index = self.candidates(order_id)
        free = [[w for w in range(NUM_WAYS) if self.free(self.sets[h][index[h]][w], epochs)] for h in range(2)]
        if free[0] or free[1]:
            half = 0 if len(free[0]) >= len(free[1]) else 1
            way = free[half][0]
            self.sets[half][index[half]][way] = (book, epoch, order_id)
            place = [half, index[half], way]
        else:
            slots = [k for k, e in enumerate(self.cam) if self.free(e, epochs)]
            if not slots:
                return False
            self.cam[slots[0]] = (book, epoch, order_id)
            place = ['cam', 0, slots[0]]
        self.live[(book, order_id)] = place + [side, price, qty]
        return True

    def remove(self, book, order_id):
        half, index, way = self.live.pop((book, order_id))[:3]
        if half == 'cam':
            self.cam[way] = None
        else:
            self.sets[half][index][way] = None

    def drop_book(self, book):
        for key in [k for k in self.live if k[0] == book]:
            del self.live[key]


# BOOK

class Book:
    def __init__(self):
        self.bound = False
        self.feed = 0
        self.instr = 0
        self.base = 0
        self.stale = False
        self.levels = [{}, {}]  # per side: price -> [qty, count]
        self.depth = [{}, {}]  # per side, every price inside the window or not
        self.slide = None
        self.epoch = 0
        self.gen = 0
        self.bank = 0
        self.chain = set()
        self.has_mid = False
        self.mid = None
        self.ln_s = None

    def in_window(self, price):
        return self.base <= price < self.base + NUM_TICKS

    def best(self, side):
        if not self.levels[side]:
            return None
        return max(self.levels[side]) if side == BID else min(self.levels[side])

    def window_levels(self):
        self.levels = [{p: v for p, v in self.depth[side].items() if self.in_window(p)} for side in (BID, ASK)]

    def flags(self):
        bid, ask = self.best(BID), self.best(ASK)
        flags = int(self.stale) << FLAG_STALE
        flags |= int(bid is None) << FLAG_BID_EMPTY
        flags |= int(ask is None) << FLAG_ASK_EMPTY
        if bid is not None and ask is not None:
            flags |= int(bid == ask) << FLAG_LOCKED
            flags |= int(bid > ask) << FLAG_CROSSED
        return flags

    def computing(self):
        return self.has_mid and not self.stale


class Strike:
    def __init__(self):
        self.prm = [None, None]  # per bank: (ln_k, mantissa, shift, c)
        self.window = [None, None]  # per bank: (lo, hi)
        self.source = [None, None]  # per bank: double-precision inputs from the host
        self.book = None  # owner book while in a chain
        self.rail = 0
        self.last = None
        self.force = False
        self.marked = False
        self.shown = None  # last call value that may have left, kept through a removal


class Slide:
    """One accepted slide and the history of its entering levels on built sides."""

    def __init__(self, index, feed, seq, old_base, shift):
        self.book, self.feed, self.seq, self.shift = index, feed, seq, shift
        self.base = old_base + shift
        if shift > 0:
            self.lo, self.hi = old_base + NUM_TICKS, self.base + NUM_TICKS
        else:
            self.lo, self.hi = self.base, old_base
        self.market = BID if shift > 0 else ASK
        self.built = [True, True]
        self.history = {}  # (side, price) -> [(seq, qty, count)], state after each slot
        self.end = None  # sequence of the clear or removal that ended it
        self.done = False

    def entering(self, side, price):
        return self.built[side] and self.lo <= price < self.hi

    def note(self, seq, side, price, qty, count):
        entries = self.history.setdefault((side, price), [])
        if entries and entries[-1][0] == seq:
            entries[-1] = (seq, qty, count)
        else:
            entries.append((seq, qty, count))

    def level_at(self, side, price, seq):
        state = (0, 0)
        for at, qty, count in self.history.get((side, price), []):
            if at > seq:
                break
            state = (qty, count)
        return state

    def waiting(self, books):
        """Sides that may report waiting: built, and the market side or a side with no live level
        outside the entering range."""
        book = books[self.book]
        mask = 0
        for side in (BID, ASK):
            if not self.built[side]:
                continue
            outside = any(not self.lo <= p < self.hi for p in book.levels[side])
            if side == self.market or not outside:
                mask |= 1 << side
        return mask


# MODEL

class Model:
    def __init__(self, half_sets=HALF_SETS, cam_depth=CAM_DEPTH):
        self.half_sets = half_sets
        self.cam_depth = cam_depth
        self.reset()

    def reset(self):
        self.table = OrderTable(self.half_sets, self.cam_depth)
        self.books = [Book() for _ in range(NUM_BOOKS)]
        self.strikes = [Strike() for _ in range(NUM_STRIKES)]
        self.block_owner = [None] * (NUM_STRIKES // BLOCK_STRIKES)
        self.expected = [None] * NUM_FEEDS
        self.bcmd = [[] for _ in range(NUM_FEEDS)]
        self.scmd = [[] for _ in range(NUM_FEEDS)]
        self.bcmd_last = [None] * NUM_FEEDS
        self.scmd_last = [None] * NUM_FEEDS
        self.feed_cnt = [[0] * 4 for _ in range(NUM_FEEDS)]
        self.book_cnt = [[0] * 5 for _ in range(NUM_BOOKS)]
        self.irq_status = 0
        self.irq_enable = 0
        self.bcmd_done = 0
        self.scmd_done = 0
        self.regs = {}
        self.staged_source = None
        self.slides = []  # accepted, in order, until complete or ended
        self.started = []  # every slide accepted since the case writer last looked
        self.slide_cnt = 0
        self.guard = GUARD_RESET
        self.seq_now = 0
        self.last_seq = [None] * NUM_FEEDS  # newest accepted sequence per feed

    # COUNTERS AND IRQ

    def irq(self, bit):
        self.irq_status |= 1 << bit

    def count_feed(self, feed, code):
        self.feed_cnt[feed][code] = min(MASK32, self.feed_cnt[feed][code] + 1)
        self.irq({FEED_GAP: IRQ_GAP, FEED_OLD: IRQ_OLD, FEED_UNSUB: IRQ_UNSUB,
                  FEED_BAD_TYPE: IRQ_ORDER}[code])

    def count_book(self, book, code):
        self.book_cnt[book][code] = min(MASK32, self.book_cnt[book][code] + 1)
        self.irq(IRQ_CMD_REJECT if code == BOOK_CMD_REJ else IRQ_ORDER)

    def set_stale(self, book):
        if not self.books[book].stale:
            self.books[book].stale = True
            self.irq(IRQ_STALE)

    # HOST COMMAND PUSHES

    def push_bcmd(self, kind, immediate, feed, book, tag, seq, instr, base, shift=0):
        fifo = self.bcmd[feed]
        if len(fifo) >= BCMD_DEPTH:
            return 2
        if not immediate:
            if self.bcmd_last[feed] is not None and seq <= self.bcmd_last[feed]:
                return 2
            self.bcmd_last[feed] = seq
        fifo.append(dict(kind=kind, immediate=immediate, book=book, tag=tag, seq=seq,
                         instr=instr, base=base & ~63 & MASK32, shift=shift))
        return 0

    def push_scmd(self, kind, immediate, feed, book, tag, seq, target, mask):
        fifo = self.scmd[feed]
        if len(fifo) >= SCMD_DEPTH:
            return 2
        if not immediate:
            if self.scmd_last[feed] is not None and seq < self.scmd_last[feed]:
                return 2
            self.scmd_last[feed] = seq
        fifo.append(dict(kind=kind, immediate=immediate, book=book, tag=tag, seq=seq,
                         target=target, mask=mask))
        return 0

    def due(self, fifo, seq):
        if fifo and (fifo[0]['immediate'] or fifo[0]['seq'] <= seq):
            return fifo.pop(0)
        return None

    def prm_write(self, strike, bank, prm, window, source, write_prm, write_win):
        s = self.strikes[strike]
        if s.book is not None and self.books[s.book].bank == bank:
            return 2
        if write_prm:
            s.prm[bank] = prm
            s.source[bank] = source
        if write_win:
            s.window[bank] = window
        return 0

    def ctrl(self, value):
        for feed in range(NUM_FEEDS):
            if value >> feed & 1:
                self.expected[feed] = None
        if value >> 8 & 1:
            self.feed_cnt = [[0] * 4 for _ in range(NUM_FEEDS)]
            self.book_cnt = [[0] * 5 for _ in range(NUM_BOOKS)]
            self.slide_cnt = 0

    # BOOK COMMANDS

    def apply_bcmd(self, cmd, feed):
        book = self.books[cmd['book']]
        kind = cmd['kind']
        status = ST_OK
        stale_cleared = False
        if kind == BCMD_ADD:
            pair = any(b.bound and b.feed == feed and b.instr == cmd['instr'] for b in self.books)
            if book.bound or pair:
                status = ST_BOUND
            else:
                self.empty_book(cmd['book'])
                book.bound, book.feed, book.instr, book.base = True, feed, cmd['instr'], cmd['base']
                book.stale = False
        elif kind == BCMD_REMOVE:
            if not (book.bound and book.feed == feed):
                status = ST_UNBOUND
            else:
                self.empty_book(cmd['book'])
                book.bound = False
                book.stale = False
        elif kind == BCMD_SLIDE:
            status = self.slide_status(cmd['book'], feed, cmd['shift'])
            if status == ST_OK:
                self.start_slide(cmd['book'], feed, cmd['shift'])
        else:
            if not (book.bound and book.feed == feed):
                status = ST_UNBOUND
            else:
                stale_cleared = book.stale
                book.stale = False
        if status != ST_OK:
            self.count_book(cmd['book'], BOOK_CMD_REJ)
        self.bcmd_done = (1 << 31) | (status << 8) | cmd['tag']
        self.irq(IRQ_BCMD_DONE)
        return status, stale_cleared

    def empty_book(self, index):
        book = self.books[index]
        book.epoch += 1
        book.levels = [{}, {}]
        book.depth = [{}, {}]
        self.table.drop_book(index)
        if book.slide is not None:
            book.slide.end = self.seq_now
            self.slides.remove(book.slide)
            book.slide = None

    # WINDOW SLIDES

    def slide_status(self, index, feed, shift):
        book = self.books[index]
        if not (book.bound and book.feed == feed):
            return ST_UNBOUND
        base = book.base + shift
        if shift == 0 or shift % 64 or abs(shift) >= NUM_TICKS or base < 0 or base + NUM_TICKS > 1 << 32:
            return ST_SLIDE_ARG
        if book.slide is not None:
            return ST_SLIDE_BUSY
        bid, ask = book.best(BID), book.best(ASK)
        if shift > 0:
            leaves = (ask is not None and ask < base) or (bid is not None and bid < base)
        else:
            top = base + NUM_TICKS
            leaves = (bid is not None and bid >= top) or (ask is not None and ask >= top)
        return ST_SLIDE_BEST if leaves else ST_OK

    def start_slide(self, index, feed, shift):
        book = self.books[index]
        slide = Slide(index, feed, self.seq_now, book.base, shift)
        old_top = book.base + NUM_TICKS
        orders = [v for k, v in self.table.live.items() if k[0] == index and v[3] == slide.market]
        if slide.market == BID:
            slide.built[BID] = any(v[4] >= old_top for v in orders)
        else:
            slide.built[ASK] = any(v[4] < book.base for v in orders)
        book.base = slide.base
        book.window_levels()
        for side in (BID, ASK):
            for price, (qty, count) in book.depth[side].items():
                if slide.entering(side, price):
                    slide.note(self.seq_now, side, price, qty, count)
        book.slide = slide
        self.slides.append(slide)
        self.started.append(slide)

    def complete_slide(self, index):
        """The slide's completion record has been seen, so its levels are all live."""
        book = self.books[index]
        slide = book.slide
        assert slide is not None, f'book {index} has no slide to complete'
        slide.done = True
        self.slides.remove(slide)
        book.slide = None
        self.slide_cnt = min(MASK32, self.slide_cnt + 1)
        self.irq(IRQ_SLIDE_DONE)
        return slide

    # ORDER EVENTS

    def level_op(self, book, side, price, dq, dc, records):
        lvl = book.depth[side].setdefault(price, [0, 0])
        lvl[0] += dq
        lvl[1] += dc
        if book.slide is not None and book.slide.entering(side, price):
            book.slide.note(self.seq_now, side, price, lvl[0], lvl[1])
        if lvl[1] == 0:
            del book.depth[side][price]
        if not book.in_window(price):
            return
        records.append((REC_LEVEL, side, price, lvl[0], lvl[1], 0, 0))
        if lvl[1] == 0:
            book.levels[side].pop(price, None)
        else:
            book.levels[side][price] = lvl

    def order_event(self, index, etype, side, order_id, price, qty):
        book = self.books[index]
        records = []
        live = self.table.lookup(index, order_id)
        if etype == ADD:
            if live is not None:
                self.count_book(index, BOOK_DUP_ADD)
                self.set_stale(index)
            elif qty == 0:
                self.count_book(index, BOOK_QTY)
                self.set_stale(index)
            elif not self.table.insert(index, order_id, book.epoch, [b.epoch for b in self.books],
                                       side, price, qty):
                self.count_book(index, BOOK_FULL)
                self.set_stale(index)
            else:
                self.level_op(book, side, price, qty, 1, records)
            return records
        if etype == CLEAR:
            self.empty_book(index)
            book.stale = False
            return [(REC_CLEAR, 0, 0, 0, 0, 0, 0)]
        if live is None:
            self.count_book(index, BOOK_UNKNOWN)
            self.set_stale(index)
            return records
        side, old_price, old_qty = live[3], live[4], live[5]
        if etype == MODIFY:
            if qty == 0:
                self.count_book(index, BOOK_QTY)
                self.set_stale(index)
            elif price == old_price:
                live[5] = qty
                self.level_op(book, side, price, qty - old_qty, 0, records)
            else:
                live[4], live[5] = price, qty
                self.level_op(book, side, old_price, -old_qty, -1, records)
                self.level_op(book, side, price, qty, 1, records)
        elif etype == DELETE:
            self.table.remove(index, order_id)
            self.level_op(book, side, old_price, -old_qty, -1, records)
        else:
            if qty == 0:
                self.count_book(index, BOOK_QTY)
                self.set_stale(index)
            elif qty < old_qty:
                live[5] = old_qty - qty
                self.level_op(book, side, old_price, -qty, 0, records)
            else:
                self.table.remove(index, order_id)
                self.level_op(book, side, old_price, -old_qty, -1, records)
                if qty > old_qty:
                    self.count_book(index, BOOK_QTY)
                    self.set_stale(index)
        return records

    def beat(self, seq, index, feed, records):
        book = self.books[index]
        bid, ask = book.best(BID), book.best(ASK)
        records = list(records) + [(REC_NONE, 0, 0, 0, 0, 0, 0)] * (2 - len(records))
        return (seq, index, feed, book.flags(), bid or 0, ask or 0) + records[0] + records[1]

    # ONE EVENT SLOT

    def event(self, feed, etype, side, instr, seq, order_id, price, qty):
        """Returns (level beats, refreshes, active books, removed strikes) of one slot."""
        expected = self.expected[feed]
        if expected is not None and seq < expected:
            self.count_feed(feed, FEED_OLD)
            return [], [], set(), []
        cmd = self.due(self.bcmd[feed], seq)
        self.seq_now = seq

        before = {b: (book.computing(), book.mid) for b, book in enumerate(self.books)}
        marked_books = set()
        cmd_status = None
        if cmd is not None:
            cmd_status, cleared = self.apply_bcmd(cmd, feed)
            if cleared:
                marked_books.add(cmd['book'])

        if expected is not None and seq > expected:
            self.count_feed(feed, FEED_GAP)
            for b, book in enumerate(self.books):
                if book.bound and book.feed == feed:
                    self.set_stale(b)
        self.expected[feed] = (seq + 1) & MASK64
        self.last_seq[feed] = seq

        target = None
        records = None
        if etype > CLEAR:
            self.count_feed(feed, FEED_BAD_TYPE)
        else:
            for b, book in enumerate(self.books):
                if book.bound and book.feed == feed and book.instr == instr:
                    target = b
            if target is None:
                self.count_feed(feed, FEED_UNSUB)
            else:
                was_stale = self.books[target].stale
                records = self.order_event(target, etype, side, order_id, price, qty)
                if etype == CLEAR and was_stale:
                    marked_books.add(target)

        beats = []
        if cmd is not None:
            beats.append(self.beat(seq, cmd['book'], feed, [(REC_CMD, 0, 0, 0, 0, cmd['tag'], cmd_status)]))
        if target is not None:
            beats.append(self.beat(seq, target, feed, records))

        for b in {target, cmd and cmd['book']} - {None}:
            self.update_mid(self.books[b])

        for b in marked_books:
            for k in self.books[b].chain:
                self.strikes[k].marked = True
        active, removed = set(), []
        scmd = self.due(self.scmd[feed], seq)
        if scmd is not None:
            active.add(scmd['book'])
            removed = self.apply_scmd(scmd, marked_books)

        refreshes = []
        for b, book in enumerate(self.books):
            was_computing, old_mid = before[b]
            if book.computing() != was_computing or book.mid != old_mid or b in marked_books:
                active.add(b)
            new_spot = book.computing() and (not was_computing or book.mid != old_mid)
            if book.computing() and (new_spot or b in marked_books) and book.chain:
                refreshes.append(self.refresh(b, seq))
        return beats, refreshes, active, removed

    def fold_update(self, index, held):
        """Bests that a fold or a completion changed outside a slot reach the mid unit as a slot's
        would. The refresh takes the newest accepted sequence of the book's feed as its stamp,
        applies no command and counts nothing. held says the book showed no mid before."""
        book = self.books[index]
        was_computing, old_mid = book.computing() and not held, book.mid
        self.update_mid(book)
        if book.computing() and book.chain and (not was_computing or book.mid != old_mid):
            return [self.refresh(index, self.last_seq[book.feed])]
        return []

    def update_mid(self, book):
        bid, ask = book.best(BID), book.best(ASK)
        if bid is None or ask is None or bid > ask or bid + ask < 1:
            book.has_mid, book.mid = False, None
        else:
            book.has_mid, book.mid = True, bid + ask
            book.ln_s = ln_s(book.mid)

    # SCHED COMMANDS

    def apply_scmd(self, cmd, marked_books):
        index = cmd['book']
        book = self.books[index]
        kind = cmd['kind']
        status = ST_OK
        removed = []
        if kind == SCMD_SWAP:
            book.bank ^= 1
            book.gen = (book.gen + 1) & 0xFF
            for k in book.chain:
                self.strikes[k].marked = True
            marked_books.add(index)
        elif kind in (SCMD_ADD, SCMD_ADD_BLOCK):
            if kind == SCMD_ADD:
                block = cmd['target'] // BLOCK_STRIKES
                members = [cmd['target']]
            else:
                block = cmd['target']
                members = [block * BLOCK_STRIKES + k for k in range(BLOCK_STRIKES) if cmd['mask'] >> k & 1]
            if self.block_owner[block] not in (None, index):
                status = ST_OWNER
            else:
                self.block_owner[block] = index
                for k in members:
                    self.add_strike(index, k)
                marked_books.add(index)
        elif kind == SCMD_REMOVE:
            removed = self.remove_strike(cmd['target'])
        elif kind == SCMD_REMOVE_BLOCK:
            block = cmd['target']
            for k in range(block * BLOCK_STRIKES, (block + 1) * BLOCK_STRIKES):
                removed += self.remove_strike(k)
            self.block_owner[block] = None
        if status != ST_OK:
            self.count_book(index, BOOK_CMD_REJ)
        self.scmd_done = (1 << 31) | (status << 8) | cmd['tag']
        self.irq(IRQ_SCMD_DONE)
        return removed

    def add_strike(self, index, k):
        self.remove_strike(k)
        s = self.strikes[k]
        s.book = index
        s.rail, s.last, s.force, s.marked = 0, None, True, True
        self.books[index].chain.add(k)

    def remove_strike(self, k):
        s = self.strikes[k]
        if s.book is None:
            return []
        self.books[s.book].chain.discard(k)
        owner, s.book = s.book, None
        return [(owner, k)]

    # REFRESH

    def refresh(self, index, seq):
        """Computes the book's chain at its ln S, as if the refresh runs to its end."""
        book = self.books[index]
        values, emitted, repeats, shown, forced = {}, [], [], {}, []
        for k in sorted(book.chain):
            s = self.strikes[k]
            call = call_delta(book.ln_s, s.prm[book.bank])
            lo, hi = s.window[book.bank]
            dirty = (s.marked or lo <= book.ln_s <= hi or s.rail == 0
                     or (s.rail == 1 and book.ln_s > hi) or (s.rail == 2 and book.ln_s < lo))
            values[k] = call
            if not dirty:
                assert call == s.last, f'strike {k} left clean off its rail'
                continue
            if s.force:
                forced.append(k)
            if s.force or call != s.last:
                emitted.append(k)
                if s.force and call == s.shown:
                    repeats.append(k)
                shown[k] = s.shown
                s.shown = call
            s.rail, s.last, s.force, s.marked = rail_of(call), call, False, False
        return dict(stamp=seq, book=index, gen=book.gen, bank=book.bank, ln_s=book.ln_s,
                    mid=book.mid, values=values, emitted=emitted, repeats=repeats,
                    shown=shown, forced=forced)

    # REGISTERS

    def read(self, addr):
        if addr == 0x000:
            return 0x514C4231
        if addr == 0x03C:
            return 0x00010000
        if addr == 0x004:
            return NUM_BOOKS | (NUM_FEEDS << 8) | (2 << 16)
        if addr == 0x008:
            return NUM_STRIKES | (NUM_TICKS << 16)
        if addr == 0x010:
            value = 1
            for f in range(NUM_FEEDS):
                value |= int(not self.bcmd[f]) << (4 + f)
                value |= int(not self.scmd[f]) << (8 + f)
            return value
        if addr == 0x014:
            return self.irq_status
        if addr == 0x018:
            return self.irq_enable
        if addr == 0x01C:
            return sum(int(b.stale) << i for i, b in enumerate(self.books))
        if addr == 0x020:
            return sum(int(b.bound) << i for i, b in enumerate(self.books))
        if addr == 0x024:
            return self.bcmd_done
        if addr == 0x028:
            return self.scmd_done
        if addr == 0x02C:
            return sum(1 << s.book for s in self.slides)
        if addr == 0x030:
            return self.guard
        if addr == 0x034:
            return self.slide_cnt
        if addr == 0x09C:
            select = self.regs.get(0x080, 0) & 0xFFF
            owner = self.block_owner[select // BLOCK_STRIKES]
            value = int(self.strikes[select].book is not None)
            if owner is not None:
                value |= 2 | owner << 4 | self.books[owner].bank << 8
            return value
        if 0x100 <= addr < 0x140:
            if (addr - 0x100) // 4 >= NUM_BOOKS:
                return 0
            b = self.books[(addr - 0x100) // 4]
            return b.gen | b.bank << 8 | int(b.bound) << 9 | int(b.stale) << 10 | b.feed << 12
        if 0x200 <= addr < 0x240:
            return self.feed_cnt[(addr - 0x200) // 16][(addr % 16) // 4]
        if 0x400 <= addr < 0x600 and (addr % 32) < 20:
            if (addr - 0x400) // 32 >= NUM_BOOKS:
                return 0
            return self.book_cnt[(addr - 0x400) // 32][(addr % 32) // 4]
        return self.regs.get(addr, 0)

    def write(self, addr, data):
        """Register write, returns the AXI4-Lite response (0 OKAY, 2 SLVERR)."""
        regs = self.regs
        if addr == 0x00C:
            self.ctrl(data)
        elif addr == 0x014:
            self.irq_status &= ~data
        elif addr == 0x018:
            self.irq_enable = data & 0x1FF
        elif addr == 0x030:
            self.guard = data & 0xFF
        elif addr == 0x054:
            seq = regs.get(0x040, 0) | regs.get(0x044, 0) << 32
            shift = regs.get(0x050, 0)
            shift -= (shift & 0x1000) << 1
            return self.push_bcmd(data & 3, data >> 2 & 1, data >> 4 & 3, data >> 8 & 15, data >> 16 & 0xFF,
                                  seq, regs.get(0x048, 0), regs.get(0x04C, 0), shift)
        elif addr == 0x070:
            seq = regs.get(0x060, 0) | regs.get(0x064, 0) << 32
            return self.push_scmd(data & 7, data >> 3 & 1, data >> 4 & 3, data >> 8 & 15, data >> 16 & 0xFF,
                                  seq, regs.get(0x068, 0) & 0xFFF, regs.get(0x06C, 0) & 0xFFFF)
        elif addr == 0x098:
            select = regs.get(0x080, 0)
            inv = regs.get(0x088, 0)
            prm = (signed32(regs.get(0x084, 0)), inv & 0x3FFFF, inv >> 24 & 0x3F, signed32(regs.get(0x08C, 0)))
            window = (signed32(regs.get(0x090, 0)), signed32(regs.get(0x094, 0)))
            return self.prm_write(select & 0xFFF, select >> 16 & 1, prm, window, self.staged_source,
                                  data & 1, data >> 1 & 1)
        elif addr in STAGING_FIELDS:
            regs[addr] = data & STAGING_FIELDS[addr]
        return 0


# RW staging registers and the bits they keep, the rest read as 0
STAGING_FIELDS = {0x040: MASK32, 0x044: MASK32, 0x048: MASK32, 0x04C: MASK32, 0x050: 0x1FFF,
                  0x060: MASK32, 0x064: MASK32, 0x068: 0xFFF, 0x06C: 0xFFFF,
                  0x080: 0x10FFF, 0x084: MASK32, 0x088: 0x3F03FFFF, 0x08C: MASK32, 0x090: MASK32, 0x094: MASK32}


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value
