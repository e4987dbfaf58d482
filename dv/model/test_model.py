import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from host import encode, window
from qlb_model import (ADD, ASK, BID, BOOK_CMD_REJ, BOOK_DUP_ADD, BOOK_FULL, BOOK_QTY, BOOK_UNKNOWN, CLEAR,
                       DELETE, EXECUTE, FEED_GAP, FEED_OLD, MODIFY, ST_OK, ST_SLIDE_ARG, ST_SLIDE_BEST,
                       ST_SLIDE_BUSY, ST_UNBOUND, Model, call_delta, call_of_d1, d1_fixed, fold0, fold1, ln_s)
from gen_cases import Case, bind, chain, same_set_ids

EMPTY = (0, 0, 0, 0, 0, 0, 0)


def bound_model(base=0):
    model = Model()
    model.write(0x040, 1)
    model.write(0x048, 0x42)
    model.write(0x04C, base)
    assert model.write(0x054, 0x7 << 16) == 0  # add instrument, named at seq 1, feed 0, book 0
    return model


def level(side, price, qty, count):
    return (1, side, price, qty, count, 0, 0)


# LEVEL BEATS

def test_small_book_beats():
    model = bound_model()
    beats = model.event(0, ADD, BID, 0x42, 1, 10, 100, 7)[0]
    assert beats == [(1, 0, 0, 0b100, 100, 0, 3, 0, 0, 0, 0, 7, 0) + EMPTY,
                     (1, 0, 0, 0b100, 100, 0) + level(BID, 100, 7, 1) + EMPTY]
    beats = model.event(0, ADD, ASK, 0x42, 2, 11, 103, 5)[0]
    assert beats == [(2, 0, 0, 0, 100, 103) + level(ASK, 103, 5, 1) + EMPTY]
    beats = model.event(0, ADD, BID, 0x42, 3, 12, 100, 4)[0]
    assert beats == [(3, 0, 0, 0, 100, 103) + level(BID, 100, 11, 2) + EMPTY]

    # modify to a new price reports the old level, then the new one
    beats = model.event(0, MODIFY, ASK, 0x42, 4, 10, 101, 9)[0]
    assert beats == [(4, 0, 0, 0, 101, 103) + level(BID, 100, 4, 1) + level(BID, 101, 9, 1)]

    # execute above live removes the order and marks the book stale
    beats = model.event(0, EXECUTE, BID, 0x42, 5, 11, 0, 6)[0]
    assert beats == [(5, 0, 0, 0b101, 101, 0) + level(ASK, 103, 0, 0) + EMPTY]
    assert model.book_cnt[0][BOOK_QTY] == 1

    # an unknown order gives a beat with no records
    beats = model.event(0, DELETE, BID, 0x42, 6, 11, 0, 0)[0]
    assert beats == [(6, 0, 0, 0b101, 101, 0) + EMPTY + EMPTY]
    assert model.book_cnt[0][BOOK_UNKNOWN] == 1

    # old sequence gives no beat, a gap is counted and the event applied
    assert model.event(0, ADD, BID, 0x42, 6, 13, 99, 1)[0] == []
    assert model.feed_cnt[0][FEED_OLD] == 1
    beats = model.event(0, ADD, BID, 0x42, 9, 13, 99, 1)[0]
    assert beats == [(9, 0, 0, 0b101, 101, 0) + level(BID, 99, 1, 1) + EMPTY]
    assert model.feed_cnt[0][FEED_GAP] == 1

    # clear-book empties the book and clears the stale flag
    beats = model.event(0, CLEAR, BID, 0x42, 10, 0, 0, 0)[0]
    assert beats == [(10, 0, 0, 0b110, 0, 0, 2, 0, 0, 0, 0, 0, 0) + EMPTY]
    assert model.read(0x01C) == 0


def test_out_of_window_order_keeps_its_place():
    model = bound_model(base=4100)
    beats = model.event(0, ADD, BID, 0x42, 1, 1, 8200, 5)[0]
    assert beats[1] == (1, 0, 0, 0b110, 0, 0) + EMPTY + EMPTY
    beats = model.event(0, MODIFY, BID, 0x42, 2, 1, 8000, 5)[0]
    assert beats == [(2, 0, 0, 0b100, 8000, 0) + level(BID, 8000, 5, 1) + EMPTY]
    assert model.event(0, ADD, BID, 0x42, 3, 1, 8000, 5)[0][0][6:] == EMPTY + EMPTY
    assert model.book_cnt[0][BOOK_DUP_ADD] == 1


# ORDER TABLE

def test_fold_values():
    assert fold0(1) == 1 and fold1(1) == 1 << 7
    assert fold0(1 << 13) == 1 and fold1(1 << 13) == 1 << 2
    assert fold0(1 << 52) == 1 and fold1(1 << 52) == 1 << 9
    assert fold1(1 << 12) == 1 << 6  # bit 12 of c0 rotates to bit 6


def test_full_set_refusal():
    model = bound_model()
    ids = same_set_ids(41, 0x0123456789ABCDEF)
    for seq, order_id in enumerate(ids[:40], 1):
        model.event(0, ADD, BID, 0x42, seq, order_id, 100, 1)
    assert model.book_cnt[0][BOOK_FULL] == 0

    # ways alternate between the halves, half 0 first, then the CAM in order
    places = [model.table.live[(0, i)][:3] for i in ids[:10]]
    index0, index1 = fold0(ids[0]), fold1(ids[0])
    assert places[:4] == [[0, index0, 0], [1, index1, 0], [0, index0, 1], [1, index1, 1]]
    assert places[8:] == [['cam', 0, 0], ['cam', 0, 1]]

    beats = model.event(0, ADD, BID, 0x42, 41, ids[40], 100, 1)[0]
    assert beats == [(41, 0, 0, 0b101, 100, 0) + EMPTY + EMPTY]
    assert model.book_cnt[0][BOOK_FULL] == 1

    # a clear frees every entry of the book at once
    model.event(0, CLEAR, BID, 0x42, 42, 0, 0, 0)
    model.event(0, ADD, BID, 0x42, 43, ids[40], 100, 1)
    assert model.table.live[(0, ids[40])][:3] == [0, index0, 0]


# DELTAS

def test_ln_s_by_hand():
    assert ln_s(1) == 0
    assert ln_s(2) == 46516320  # round(ln 2 * 2^26)
    assert ln_s(3) == 46516320 + 27210303  # e = 1, i = 512, f = 0, L[512] = round(ln 1.5 * 2^26)
    assert abs(ln_s(20001) - math.log(20001) * 2**26) < 4


def test_delta_by_hand():
    t1 = 534092  # round(Phi(3/128) * 2^20)
    assert call_of_d1(0) == 16384
    assert call_of_d1(1 << 21) == (t1 + 16) // 32 == 16690
    assert call_of_d1(-(1 << 21)) == ((1 << 20) - t1 + 16) // 32 == 16078
    assert call_of_d1(1 << 29) == 32767 and call_of_d1(-(1 << 29)) == 0
    t2 = round(0.5 * math.erfc(-(6 / 128) / math.sqrt(2)) * 2**20)
    assert call_of_d1(3 << 20) == (t1 + (t2 - t1) // 2 + 16) // 32

    # d1 = (ln S - ln K) * M / 2^(SH + 5) + c, with ln S - ln K = 2^26 and M / 2^SH = 128/3
    prm = (0, 174763, 12, 0)
    assert d1_fixed(1 << 26, prm) == (174763 << 26) >> 17
    assert call_delta(1 << 26, prm) == call_of_d1((174763 << 26) >> 17)


def test_encoding_and_window():
    prm = encode(20000.0, 0.2, 0.25, 0.01)
    assert prm[1] >> 17 == 1 and abs(prm[1] * 2.0 ** -prm[2] - (128 / 3) / 0.1) < 1e-3
    lo, hi = window(prm)
    assert d1_fixed(lo - 1, prm) <= -(1 << 29) < d1_fixed(lo, prm)
    assert d1_fixed(hi, prm) < 1 << 29 <= d1_fixed(hi + 1, prm)
    assert call_delta(lo - 1, prm) == 0 and call_delta(hi + 1, prm) == 32767


def test_dirty_rule_and_emission():
    model = bound_model()
    prm = encode(4002.0, 0.01, 1.0, 0.0)
    lo, hi = window(prm)
    for bank in (0, 1):
        model.strikes[0].prm[bank] = prm
        model.strikes[0].window[bank] = (lo, hi)
    model.push_scmd(1, 0, 0, 0, 5, 1, 0, 0)
    model.event(0, ADD, BID, 0x42, 1, 1, 2000, 1)
    first = model.event(0, ADD, ASK, 0x42, 2, 2, 2002, 1)[1][0]
    assert first['stamp'] == 2 and first['emitted'] == [0]
    assert abs(first['values'][0] - 16384) < 100

    # off its rails the strike is dirty and emits on every change
    assert model.event(0, MODIFY, ASK, 0x42, 3, 2, 2001, 1)[1][0]['emitted'] == [0]

    # at the high rail it stays clean while ln S stays above hi, and emits once it drops below lo
    assert model.event(0, MODIFY, ASK, 0x42, 4, 2, 2300, 1)[1][0]['values'][0] == 32767
    assert model.event(0, MODIFY, BID, 0x42, 5, 1, 2200, 1)[1][0]['emitted'] == []
    assert model.strikes[0].rail == 2
    low = model.event(0, MODIFY, BID, 0x42, 6, 1, 1400, 1)[1][0]
    assert low['emitted'] == [0] and low['values'][0] == 0


def test_command_fifo_rules():
    model = Model()
    assert model.push_bcmd(3, 0, 1, 0, 1, 10, 0, 0) == 0
    assert model.push_bcmd(3, 0, 1, 0, 2, 10, 0, 0) == 2  # not above the last named
    for tag in range(3):
        assert model.push_bcmd(3, 1, 1, 0, tag, 0, 0, 0) == 0
    assert model.push_bcmd(3, 1, 1, 0, 9, 0, 0, 0) == 2  # full
    assert model.push_scmd(0, 0, 2, 0, 1, 10, 0, 0) == 0
    assert model.push_scmd(0, 0, 2, 0, 2, 10, 0, 0) == 0  # equal is allowed
    assert model.push_scmd(0, 0, 2, 0, 3, 9, 0, 0) == 2  # below the last named

    # the head waits for the first accepted event with a sequence at least its own
    beats = model.event(1, ADD, BID, 7, 8, 1, 1, 1)[0]
    assert beats == [] and model.read(0x024) == 0
    model.event(1, ADD, BID, 7, 12, 1, 1, 1)
    assert model.read(0x024) == 1 << 31 | 2 << 8 | 1
    model.event(2, ADD, BID, 7, 10, 1, 1, 1)
    model.event(2, ADD, BID, 7, 11, 1, 1, 1)
    assert model.books[0].gen == 2 and model.books[0].bank == 0


def test_command_restarts_cover_the_chain():
    case = Case('restart_probe')
    bind(case, [(0, 0, 0x42, 0)])
    case.add(0x42, BID, 1, 1999, 5)
    case.add(0x42, ASK, 2, 2001, 5)
    case.quiet()
    sources = {k: (3990.0 + 10 * k, 0.2, 0.5, 0.01) for k in range(4)}
    chain(case, 0, 0, sources, lambda: case.add(0x42, BID, 0x100 + case.slot, 1900, 1))
    case.idle(400)

    # mid change, a swap restarting it, then a removal in the next slot
    seq = case.next_seq[0]
    start = len(case.dlt)
    case.host.bank_swap(0, 0, 0x21, seq=seq + 1)
    case.host.remove_strike(0, 0, 3, 0x22, seq=seq + 2)
    case.add(0x42, BID, 3, 2000, 5)
    case.add(0x42, BID, 4, 1950, 1)
    case.add(0x42, BID, 5, 1951, 1)
    case.quiet()
    kept = {(v['stamp'], v['strike']): v for v in case.vlines if not v['omit']}
    assert all((seq, k) in kept for k in range(4))
    assert [k for k in range(4) if (seq + 1, k) in kept] == [0, 1, 2]
    assert all(kept[(seq + 1, k)]['bank'] == 1 and kept[(seq + 1, k)]['call'] == kept[(seq, k)]['call']
               for k in range(3))
    assert not [line for line in case.dlt[start:] if line and line.startswith('M ')]

    # a removal long after the add keeps the add's stamp
    seq = case.next_seq[0]
    case.host.add_strike(0, 0, 3, 0x23, seq=seq)
    case.add(0x42, BID, 6, 1952, 1)
    case.idle(400)
    case.host.remove_strike(0, 0, 3, 0x24, seq=seq + 1)
    case.add(0x42, BID, 7, 1953, 1)
    assert all((seq, k) in {(v['stamp'], v['strike']) for v in case.vlines if not v['omit']} for k in range(4))


# WINDOW SLIDES

def slide_model(base=8192):
    model = bound_model(base)
    seq = 1
    for order_id, side, price in ((1, BID, base + 1100), (2, BID, base + 100), (3, ASK, base + 1110),
                                  (4, ASK, base + 4200), (5, ASK, base + 5000), (6, BID, base - 10)):
        model.event(0, ADD, side, 0x42, seq, order_id, price, 5)
        seq += 1
    return model, seq


def push_slide(model, shift, seq, book=0, feed=0, tag=9):
    model.write(0x040, seq)
    model.write(0x050, shift & 0x1FFF)
    return model.write(0x054, 2 | feed << 4 | book << 8 | tag << 16)


def test_slide_checks_in_order():
    model, seq = slide_model()
    cases = [(64, 3, ST_UNBOUND), (0, 0, ST_SLIDE_ARG), (96, 0, ST_SLIDE_ARG), (-4096, 0, ST_SLIDE_ARG),
             (4096, 0, ST_SLIDE_ARG), (2048, 0, ST_SLIDE_BEST), (-3072, 0, ST_SLIDE_BEST), (64, 0, ST_OK),
             (64, 0, ST_SLIDE_BUSY), (0, 0, ST_SLIDE_ARG)]
    for shift, book, status in cases:
        assert push_slide(model, shift, seq, book) == 0
        beats = model.event(0, ADD, BID, 0x42, seq, 100 + seq, 8200, 1)[0]
        assert beats[0][6] == 3 and beats[0][12] == status, (shift, book, beats[0])
        seq += 1
    assert model.book_cnt[0][BOOK_CMD_REJ] == 8 and model.book_cnt[3][BOOK_CMD_REJ] == 1
    assert model.read(0x02C) == 1


def test_slide_up_empties_leaving_and_builds_asks():
    model, seq = slide_model()
    assert push_slide(model, 1024, seq) == 0
    model.event(0, ADD, ASK, 0x42, seq, 7, 8192 + 4100, 3)
    book = model.books[0]
    slide = book.slide
    assert book.base == 9216 and (slide.lo, slide.hi) == (12288, 13312)
    assert slide.built == [False, True]
    assert 8292 not in book.levels[BID] and book.levels[ASK][12392] == [5, 1]
    assert slide.level_at(ASK, 12392, seq) == (5, 1) and slide.level_at(ASK, 13192, seq) == (5, 1)
    assert slide.level_at(ASK, 12392, seq - 1) == (0, 0)
    assert slide.waiting(model.books) == 0

    # a modify into the entering range is noted against its sequence
    model.event(0, MODIFY, ASK, 0x42, seq + 1, 3, 12392, 2)
    assert slide.level_at(ASK, 12392, seq + 1) == (7, 2) and slide.level_at(ASK, 12392, seq) == (5, 1)
    assert slide.waiting(model.books) == 1 << ASK
    completed = model.complete_slide(0)
    assert completed is slide and model.read(0x034) == 1 and model.irq_status >> 8 & 1
    assert book.slide is None and model.read(0x02C) == 0


def test_slide_builds_the_market_side_only_with_an_order_beyond():
    model, seq = slide_model()
    assert push_slide(model, -1024, seq) == 0
    model.event(0, ADD, BID, 0x42, seq, 7, 8000, 1)
    slide = model.books[0].slide
    assert slide.built == [True, False] and (slide.lo, slide.hi) == (7168, 8192)
    assert model.books[0].levels[BID][8182] == [5, 1]
    assert slide.waiting(model.books) == 0
    model.complete_slide(0)

    model.event(0, ADD, ASK, 0x42, seq + 1, 8, 7000, 1)
    assert push_slide(model, -64, seq + 2) == 0
    model.event(0, ADD, BID, 0x42, seq + 2, 9, 7500, 1)
    assert model.books[0].slide.built == [True, True]
    assert model.books[0].slide.waiting(model.books) == 1 << ASK


def test_clear_ends_a_slide():
    model, seq = slide_model()
    assert push_slide(model, 1024, seq) == 0
    model.event(0, ADD, BID, 0x42, seq, 7, 10000, 1)
    slide = model.books[0].slide
    model.event(0, CLEAR, BID, 0x42, seq + 1, 0, 0, 0)
    assert slide.end == seq + 1 and model.books[0].slide is None and not model.slides
    assert model.books[0].base == 9216 and model.read(0x034) == 0
    assert push_slide(model, 64, seq + 2) == 0
    beats = model.event(0, ADD, BID, 0x42, seq + 2, 8, 10000, 1)[0]
    assert beats[0][12] == ST_OK


def test_fold_update_takes_the_newest_sequence():
    model = bound_model()
    prm = encode(2000.0, 0.2, 1.0, 0.0)
    model.strikes[0].prm = [prm, prm]
    model.strikes[0].window = [window(prm), window(prm)]
    model.block_owner[0] = 0
    model.add_strike(0, 0)
    model.event(0, ADD, BID, 0x42, 1, 1, 999, 5)
    first = model.event(0, ADD, ASK, 0x42, 2, 2, 1001, 5)[1]
    assert [r['stamp'] for r in first] == [2] and first[0]['emitted'] == [0]

    # an unbound event moves the feed's sequence on, and only a held mid comes back
    model.event(0, ADD, BID, 0x99, 3, 3, 1, 1)
    assert model.fold_update(0, held=False) == []
    again = model.fold_update(0, held=True)
    assert [r['stamp'] for r in again] == [3] and again[0]['emitted'] == []
    assert again[0]['values'] == first[0]['values'] and again[0]['mid'] == 2000


if __name__ == '__main__':
    tests = [(name, f) for name, f in sorted(globals().items()) if name.startswith('test_')]
    for name, test in tests:
        test()
        print(f'{name} passed')
    print(f'{len(tests)} tests passed')
