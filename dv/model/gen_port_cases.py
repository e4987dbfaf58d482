import math
import random

from gen_cases import SETTLE, Case, bind, chain, read_book_registers, unsub_filler
from gen_slide_cases import SlideCase, slide_registers
from host import encode
from qlb_model import ASK, BID, BLOCK_STRIKES, BOOK_FULL, NUM_STRIKES, NUM_TICKS, REC_LEVEL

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


def sigma_chain(rng, strikes, mid, vol_range, spread):
    """Strikes with sigma*sqrt(T) from vol_range and K within spread sigma of mid (half ticks)."""
    sources = {}
    for k in strikes:
        vol = rng.uniform(*vol_range)
        sources[k] = flat_source(mid * math.exp(rng.uniform(-spread, spread) * vol), vol)
    return sources


def block_push(case, command, feed, book, block, *mask):
    """A push of one named block command, to be given its sequence."""
    return lambda seq: command(feed, book, block, *mask, case.next_tag(), seq=seq)


def feed_rounds(case, pushes):
    """Named sched commands of every feed at once, eight a feed and a filler event each per round.
    pushes maps a feed to a list of functions that push one command at a sequence."""
    queues = {feed: list(items) for feed, items in pushes.items()}
    while any(queues.values()):
        batch = {feed: (case.next_seq[feed], items[:8]) for feed, items in queues.items() if items}
        for feed, (seq, items) in batch.items():
            for push in items:
                assert push(seq) == 0, f'{case.name}: sched command on feed {feed} refused'
        for feed, (_, items) in batch.items():
            for _ in items:
                unsub_filler(case, feed)()
        case.quiet()
        queues = {feed: items[8:] for feed, items in queues.items()}


def chains_by_feed(case, entries):
    """Stages bank 0 of every strike of (feed, book, sources) entries, then adds the chains by
    block on all feeds at once. No bank swap follows in the case, so bank 1 is left unstaged,
    which halves the host writes of the set-up."""
    pushes = {}
    for feed, book, sources in entries:
        blocks = {}
        for strike, source in sorted(sources.items()):
            case.host.stage(strike, 0, source)
            blocks[strike // BLOCK_STRIKES] = blocks.get(strike // BLOCK_STRIKES, 0) | 1 << (strike % BLOCK_STRIKES)
        pushes.setdefault(feed, []).extend(block_push(case, case.host.add_block, feed, book, block, mask)
                                           for block, mask in sorted(blocks.items()))
    feed_rounds(case, pushes)
    for _, book, sources in entries:
        assert case.model.books[book].chain == set(sources), f'{case.name}: book {book} chain'


# Chain length of the long books, the numbers k of them refreshed and book 15's gaps after the
# last of their events. The full sweep (every k from 5 to 15, gaps 0, 2, 9, 25 and 58, both
# lengths) adds 3.6 minutes of simulation to the 2.3 of the set-up, so the grid is thinned. On the
# RTL of its time, the first delta of a 128-strike run took the cycles of the 256-strike run.
EVERY_BOOK_RUNS = ((256, (5, 9, 15), (0, 9, 58)), (128, (5, 9, 15), (0, 58)))


def case_latency_every_book():
    """Books 0 to 14 (feeds 0 to 3 in turn) with 256 strikes each and book 15 on feed 3 with
    strikes 4,064 to 4,095, all with window base 2,048 and best bid and ask m - 1 and m + 1.
    Each run moves the bid of books 0 to k - 1 by 8 ticks in consecutive slots, one event every
    2 cycles, and book 15's bid a gap of 0 to 58 cycles after the last of them. Then the long
    chains are cut to their first 128 strikes and runs are repeated."""
    case = Case('latency_every_book')
    own_ranges(case)
    rng = random.Random(4095)
    m, base, instr_base = 4096, 2048, 0xD00
    longs, short_book = 15, 15
    feed_of = {book: book % 4 for book in range(longs)}
    feed_of[short_book] = 3
    instr = {book: instr_base + book for book in feed_of}
    bind(case, [(feed_of[book], book, instr[book], base) for book in sorted(feed_of)])
    for book in sorted(feed_of):  # the slots of the named binds, before any chain command
        unsub_filler(case, feed_of[book])()
    case.quiet()
    assert all(case.model.books[book].bound for book in feed_of)
    chains = {book: list(range(256 * book, 256 * (book + 1))) for book in range(longs)}
    chains[short_book] = list(range(NUM_STRIKES - 32, NUM_STRIKES))
    chains_by_feed(case, [(feed_of[book], book, sigma_chain(rng, chains[book], 2 * m, (0.02, 0.06), 2.0))
                          for book in sorted(chains)])
    for book in sorted(feed_of):
        case.add(instr[book], BID, 1, m - 1, 5, feed=feed_of[book])
        case.add(instr[book], ASK, 2, m + 1, 5, feed=feed_of[book])
    case.quiet()
    assert all(case.model.books[book].mid == 2 * m for book in feed_of)

    bids = {book: m - 1 for book in feed_of}

    def move(book, **kw):
        """Moves the book's bid from m - 1 to m - 9 or back, which refreshes its whole chain."""
        bids[book] = m - 9 if bids[book] == m - 1 else m - 1
        case.modify(instr[book], 1, bids[book], 5, feed=feed_of[book], **kw)
        record = case.pending[book]
        assert record['exact'] and sorted(record['emitted']) == chains[book], f'{case.name}: book {book} refresh'

    for length, counts, gaps in EVERY_BOOK_RUNS:
        if len(chains[0]) > length:
            case.note(f'long chains cut to their first {length} strikes')
            pushes = {}
            for book in range(longs):
                blocks = range((256 * book + length) // BLOCK_STRIKES, 256 * (book + 1) // BLOCK_STRIKES)
                pushes.setdefault(feed_of[book], []).extend(
                    block_push(case, case.host.remove_block, feed_of[book], book, block) for block in blocks)
                chains[book] = chains[book][:length]
            feed_rounds(case, pushes)
            assert all(case.model.books[book].chain == set(chains[book]) for book in range(longs))
        for others in counts:
            for gap in gaps:
                case.note(f'book {short_book} moves {gap} cycles after {others} books refresh {length} strikes')
                for book in range(others):
                    move(book, gap=1)
                # The short chain's last delta is bounded as in latency_many_books
                move(short_book, gap=gap, latency=(40, 40 + 32 * (others + 1)))
                case.quiet()
    return case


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
              case_latency_many_books, case_fold_full_level, case_latency_every_book]
