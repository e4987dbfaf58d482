import random

from gen_cases import SETTLE, bind, chain, read_book_registers, unsub_filler
from gen_slide_cases import SlideCase, slide_registers
from host import encode
from qlb_model import ASK, BID, NUM_TICKS

FOLD_QUIET = 3000  # cycles without an event of the book after the slide's slot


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
    case.wait_slide(0, known=True)
    case.quiet()
    assert case.known[0] and all(f'M {seq} {k}' in case.dlt for k in range(32))
    slide_registers(case, [0])
    read_book_registers(case, [0], [0])
    return case


PORT_CASES = [case_refresh_fold_mid]
