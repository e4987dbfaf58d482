import math

from scipy.stats import norm

from qlb_model import (BCMD_ADD, BCMD_REMOVE, BCMD_SLIDE, BCMD_STALE_CLEAR, BLOCK_STRIKES, SCMD_ADD,
                       SCMD_ADD_BLOCK, SCMD_REMOVE, SCMD_REMOVE_BLOCK, SCMD_SWAP, d1_fixed, sat32)

CTRL = 0x00C
STATUS = 0x010
IRQ_STATUS = 0x014
IRQ_ENABLE = 0x018
STALE = 0x01C
BOUND = 0x020
BCMD_DONE = 0x024
SCMD_DONE = 0x028
BCMD_SEQ_LO, BCMD_SEQ_HI, BCMD_INSTR, BCMD_BASE, BCMD_SHIFT, BCMD_PUSH = 0x040, 0x044, 0x048, 0x04C, 0x050, 0x054
SCMD_SEQ_LO, SCMD_SEQ_HI, SCMD_TARGET, SCMD_MASK, SCMD_PUSH = 0x060, 0x064, 0x068, 0x06C, 0x070
SLIDE_STATUS, GUARD, SLIDE_CNT, GUARD_CNT = 0x02C, 0x030, 0x034, 0x038
PRM_STRIKE, PRM_LNK, PRM_INV, PRM_C, PRM_WLO, PRM_WHI, PRM_WRITE, PRM_STATE = range(0x080, 0x0A0, 4)

SCALE = 128 / 3


def book_state(book):
    return 0x100 + 4 * book


def feed_cnt(feed, code):
    return 0x200 + 16 * feed + 4 * code


def book_cnt(book, code):
    return 0x400 + 32 * book + 4 * code


# PARAMETER ENCODING

def encode(strike, sigma, expiry, rate):
    """Fixed-point parameters of a strike given in half ticks."""
    vol = sigma * math.sqrt(expiry)
    ln_k = round(math.log(strike) * 2**26)
    inverse = SCALE / vol
    shift = 0
    while shift < 63 and round(inverse * 2 ** (shift + 1)) < 1 << 18:
        shift += 1
    mantissa = round(inverse * 2**shift)
    c = sat32(round(SCALE * (rate + sigma * sigma / 2) * expiry / vol * 2**21))
    return ln_k, mantissa, shift, c


def window(prm):
    """Smallest and largest ln S at which |d1| < 2^29, so the call delta is off its rails."""
    low, high = -(1 << 31), (1 << 31) - 1
    while low < high:
        middle = (low + high) // 2
        if d1_fixed(middle, prm) > -(1 << 29):
            high = middle
        else:
            low = middle + 1
    lo = low
    low, high = -(1 << 31), (1 << 31) - 1
    while low < high:
        middle = (low + high + 1) // 2
        if d1_fixed(middle, prm) < 1 << 29:
            low = middle
        else:
            high = middle - 1
    return lo, low


def exact_call(mid, source):
    strike, sigma, expiry, rate = source
    vol = sigma * math.sqrt(expiry)
    d1 = (math.log(mid) - math.log(strike)) / vol + (rate + sigma * sigma / 2) * expiry / vol
    return float(norm.cdf(d1))


# HOST SEQUENCES

class Host:
    def __init__(self, case):
        self.case = case

    def write(self, addr, data):
        return self.case.write(addr, data)

    def read(self, addr, mask=0xFFFFFFFF):
        return self.case.read(addr, mask)

    def book_command(self, kind, feed, book, tag, seq=None, instr=0, base=0):
        if seq is not None:
            self.write(BCMD_SEQ_LO, seq & 0xFFFFFFFF)
            self.write(BCMD_SEQ_HI, seq >> 32)
        if kind == BCMD_ADD:
            self.write(BCMD_INSTR, instr)
            self.write(BCMD_BASE, base)
        return self.write(BCMD_PUSH, kind | int(seq is None) << 2 | feed << 4 | book << 8 | tag << 16)

    def add_instrument(self, feed, book, instr, base, tag, seq=None):
        return self.book_command(BCMD_ADD, feed, book, tag, seq, instr, base)

    def remove_instrument(self, feed, book, tag, seq=None):
        return self.book_command(BCMD_REMOVE, feed, book, tag, seq)

    def stale_clear(self, feed, book, tag, seq=None):
        return self.book_command(BCMD_STALE_CLEAR, feed, book, tag, seq)

    def slide(self, feed, book, tag, shift, seq=None):
        self.write(BCMD_SHIFT, shift & 0x1FFF)
        return self.book_command(BCMD_SLIDE, feed, book, tag, seq)

    def sched_command(self, kind, feed, book, tag, seq=None, target=0, mask=0):
        if seq is not None:
            self.write(SCMD_SEQ_LO, seq & 0xFFFFFFFF)
            self.write(SCMD_SEQ_HI, seq >> 32)
        if kind != SCMD_SWAP:
            self.write(SCMD_TARGET, target)
        if kind == SCMD_ADD_BLOCK:
            self.write(SCMD_MASK, mask)
        return self.write(SCMD_PUSH, kind | int(seq is None) << 3 | feed << 4 | book << 8 | tag << 16)

    def bank_swap(self, feed, book, tag, seq=None):
        return self.sched_command(SCMD_SWAP, feed, book, tag, seq)

    def add_strike(self, feed, book, strike, tag, seq=None):
        return self.sched_command(SCMD_ADD, feed, book, tag, seq, strike)

    def remove_strike(self, feed, book, strike, tag, seq=None):
        return self.sched_command(SCMD_REMOVE, feed, book, tag, seq, strike)

    def add_block(self, feed, book, block, mask, tag, seq=None):
        return self.sched_command(SCMD_ADD_BLOCK, feed, book, tag, seq, block, mask)

    def remove_block(self, feed, book, block, tag, seq=None):
        return self.sched_command(SCMD_REMOVE_BLOCK, feed, book, tag, seq, block)

    def stage(self, strike, bank, source):
        """Writes one strike's parameters and window into one bank, returns the response."""
        prm = encode(*source)
        lo, hi = window(prm)
        self.write(PRM_STRIKE, strike | bank << 16)
        self.write(PRM_LNK, prm[0] & 0xFFFFFFFF)
        self.write(PRM_INV, prm[1] | prm[2] << 24)
        self.write(PRM_C, prm[3] & 0xFFFFFFFF)
        self.write(PRM_WLO, lo & 0xFFFFFFFF)
        self.write(PRM_WHI, hi & 0xFFFFFFFF)
        self.case.model.staged_source = source
        return self.write(PRM_WRITE, 3)

    def add_chain(self, feed, book, sources, tag, seq=None):
        """Stages both banks of every strike in sources (strike -> parameters) and adds them by block."""
        blocks = {}
        for strike, source in sorted(sources.items()):
            self.stage(strike, 0, source)
            self.stage(strike, 1, source)
            blocks.setdefault(strike // BLOCK_STRIKES, 0)
            blocks[strike // BLOCK_STRIKES] |= 1 << (strike % BLOCK_STRIKES)
        for block, mask in sorted(blocks.items()):
            self.add_block(feed, book, block, mask, tag, seq)
