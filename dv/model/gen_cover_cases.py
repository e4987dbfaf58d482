import random

from gen_cases import SETTLE, Case, bind, chain, near_sources, read_book_registers, same_set_ids, unsub_filler
from qlb_model import ADD, ASK, BID


def case_cover_forwarding():
    case = Case('cover_forwarding')
    a = 0x7C0
    bind(case, [(0, 0, a, 4096)])
    case.add(a, BID, 1, 6000, 10)
    case.add(a, ASK, 2, 6010, 10)

    # Events three cycles apart forward from the row written a cycle earlier
    case.note('one order, events three and four cycles apart')
    for n in range(4):
        oid = 0x3000 + n
        case.add(a, BID, oid, 5990 + n, 20, gap=1)
        case.modify(a, oid, 5990 + n, 25, gap=2)
        case.modify(a, oid, 5980, 30, gap=2)
        case.execute(a, oid, 10, gap=3)
        case.delete(a, oid, gap=2)
    case.idle(50)

    case.note('orders in the CAM, back to back')
    ids = same_set_ids(12, 0x0F1E2D3C4B5A6978)
    for oid in ids[:8]:
        case.add(a, ASK, oid, 6020, 1, gap=1)
    for gap in (0, 1, 2):
        for oid in ids[8:12]:
            case.add(a, ASK, oid, 6021, 2, gap=gap)
            case.modify(a, oid, 6022, 3, gap=gap)
            case.modify(a, oid, 6022, 4, gap=gap)
            case.execute(a, oid, 1, gap=gap)
            case.delete(a, oid, gap=gap)
    case.quiet()
    read_book_registers(case, [0], [0])
    return case


def case_cover_readd_in_flight():
    case = Case('cover_readd_in_flight')
    rng = random.Random(2718)
    a = 0x7C1
    bind(case, [(0, 0, a, 0)])
    case.add(a, BID, 1, 1999, 5)
    case.add(a, ASK, 2, 2001, 5)
    case.quiet()
    chain(case, 0, 0, near_sources(rng, range(64), 4000), unsub_filler(case, 0))
    case.idle(SETTLE)

    # The removal lands a few slots after a mid change, once the refresh has
    # dispatched, and the add rides on a second mid change in the next slot. The
    # add then computes a call that differs from the one shown before it.
    bid, ask = 1900, 2101
    for kind in ('strike', 'block'):
        for offset in range(2, 8):
            case.note(f'{kind} removed {offset} slots after a mid change, added at the next one')
            seq = case.next_seq[0]
            if kind == 'strike':
                case.host.remove_strike(0, 0, offset - 1, case.next_tag(), seq=seq + offset)
                case.host.add_strike(0, 0, offset - 1, case.next_tag(), seq=seq + offset + 1)
            else:
                case.host.remove_block(0, 0, 0, case.next_tag(), seq=seq + offset)
                case.host.add_block(0, 0, 0, 0xFFFF, case.next_tag(), seq=seq + offset + 1)
            case.modify(a, 1, bid, 5)
            for _ in range(offset):
                unsub_filler(case, 0)()
            case.modify(a, 2, ask, 5)
            case.idle(SETTLE)
            bid, ask = 3899 - bid, 4102 - ask
    return case


def case_cover_sequences():
    case = Case('cover_sequences')
    instrs = [0x7D0 + feed for feed in range(4)]
    for feed in range(4):
        case.next_seq[feed] = feed << 32 | 1
    bind(case, [(feed, feed, instrs[feed], 4096) for feed in range(4)])
    for feed in range(4):
        case.add(instrs[feed], BID, 1, 5000, 10, feed=feed)
        case.add(instrs[feed], ASK, 2, 5010, 10, feed=feed)
    case.quiet()

    for feed in range(4):
        instr = instrs[feed]
        case.note(f'duplicate, old and gap on feed {feed}')
        last = case.next_seq[feed] - 1
        case.ev(ADD, BID, instr, 3, 4990, 5, feed=feed, seq=last)
        case.ev(ADD, BID, instr, 4, 4991, 5, feed=feed, seq=last - 1)
        case.add(instr, BID, 5, 4992, 5, feed=feed)
        case.ev(ADD, ASK, instr, 6, 5020, 5, feed=feed, seq=case.next_seq[feed] + 3)
        case.add(instr, ASK, 7, 5021, 5, feed=feed)
        case.idle(100)
    case.quiet()
    read_book_registers(case, range(4), range(4))
    return case


def case_cover_backpressure():
    case = Case('cover_backpressure')
    rng = random.Random(3141)
    a = 0x7C2
    bind(case, [(0, 0, a, 0)])
    case.add(a, BID, 1, 1999, 5)
    case.add(a, ASK, 2, 2001, 5)
    case.quiet()
    chain(case, 0, 0, near_sources(rng, range(64), 4000), unsub_filler(case, 0))
    case.idle(SETTLE)

    # Both consumers stop, so the level FIFO fills behind its credits and the
    # delta FIFO behind the refresh. The events must fit in the level and input
    # FIFOs, because the next B line is not read while a beat waits for
    # o_ev_tready.
    case.note('both outputs stopped with their FIFOs full')
    case.backpressure(0, 0)
    case.modify(a, 1, 1900, 5)
    for n in range(23):
        case.add(a, BID, 0x100 + n, 1800 + n, 1)
    case.idle(300)
    case.backpressure(100, 100)
    case.quiet()
    case.modify(a, 1, 1999, 5)
    case.idle(SETTLE)
    return case


COVER_CASES = [case_cover_forwarding, case_cover_readd_in_flight, case_cover_sequences, case_cover_backpressure]
