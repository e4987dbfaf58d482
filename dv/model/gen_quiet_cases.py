import random

from gen_cases import SETTLE, Case, bind, chain, near_sources, rail_strike, unsub_filler
from qlb_model import ASK, BID, BLOCK_STRIKES, ln_s

# The bound checker of the testbench waits 2,112 cycles for a dirty strike, so
# every followed mid change is left alone for longer than that.
QUIET = 3000
FOLLOWED = 0  # strike the bound checker follows without +fv_bound_strike


def dirty(case, book, k, mid):
    """The dirty rule of the interface note for strike k at a new mid of its book."""
    strike = case.model.strikes[k]
    lo, hi = strike.window[case.model.books[book].bank]
    spot = ln_s(mid)
    return (strike.marked or lo <= spot <= hi or strike.rail == 0
            or (strike.rail == 1 and spot > hi) or (strike.rail == 2 and spot < lo))


def quiet_move(case, book, instr, order_id, price, qty, followed, feed):
    """One mid change from an idle engine that leaves the followed strikes dirty, then a long quiet."""
    state = case.model.books[book]
    bid, ask = state.best(BID), state.best(ASK)
    mid = price + ask if order_id == 1 else bid + price
    assert case.settled and not case.pending, f'{case.name}: engine not idle before the move'
    for k in followed:
        assert k in state.chain and dirty(case, book, k, mid), f'{case.name}: strike {k} not dirty at mid {mid}'
    case.note(f'mid to {mid}, then {QUIET} quiet cycles')
    seq = case.modify(instr, order_id, price, qty, feed=feed)
    assert state.mid == mid, f'{case.name}: mid {state.mid} after seq {seq}, not {mid}'
    record = case.pending[book]
    assert record['stamp'] == seq and record['exact'], f'{case.name}: refresh of seq {seq} is not exact'
    case.idle(QUIET)


def case_quiet_chain():
    case = Case('quiet_chain')
    rng = random.Random(2112)
    a = 0xE00
    centre = 10000
    bind(case, [(0, 0, a, 8192)])
    case.add(a, BID, 1, centre - 5, 10)
    case.add(a, ASK, 2, centre + 5, 10)
    case.quiet()

    # 192 even and 192 odd strikes, so both lanes run the whole chain
    chain(case, 0, 0, near_sources(rng, range(24 * BLOCK_STRIKES), 2 * centre), unsub_filler(case, 0))
    case.idle(SETTLE)

    for order_id, price in ((1, centre - 2), (2, centre + 9), (1, centre - 8), (2, centre + 3)):
        quiet_move(case, 0, a, order_id, price, 10, [FOLLOWED], 0)
    return case


def case_quiet_far_strike():
    case = Case('quiet_far_strike')
    rng = random.Random(2345)
    far = 2345  # odd, lane 1, position 9 of block 146
    case.plusargs.append(f'+fv_bound_strike={far}')
    a = 0xE05
    book, feed = 5, 2
    bind(case, [(feed, book, a, 8192)])
    case.add(a, BID, 1, 9000, 10, feed=feed)
    case.add(a, ASK, 2, 9010, 10, feed=feed)
    case.quiet()

    # Block 0 and blocks 140 to 159, so the far strike sits well past the first block.
    # It is off its rails only for mids of 18,500 to 21,000 half ticks, and the moves
    # take it out to either rail and back.
    strikes = list(range(BLOCK_STRIKES)) + list(range(140 * BLOCK_STRIKES, 160 * BLOCK_STRIKES))
    sources = near_sources(rng, strikes, 20000)
    sources[far] = rail_strike(20000, 18500, 21000)
    sources[FOLLOWED] = (20000, 0.3 / 0.5, 0.25, 0.01)
    chain(case, feed, book, sources, unsub_filler(case, feed))
    case.idle(SETTLE)
    assert case.model.strikes[far].rail == 1, f'{case.name}: strike {far} does not start at the low rail'

    for order_id, price in ((2, 11000), (1, 10990), (1, 9000), (2, 9010), (2, 10000)):
        quiet_move(case, book, a, order_id, price, 10, [FOLLOWED, far], feed)
    return case


QUIET_CASES = [case_quiet_chain, case_quiet_far_strike]
