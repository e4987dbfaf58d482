import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from qlb_model import ADD, BID, BOOK_FULL, Model


def fill(order_ids):
    """Adds orders to one book until the first add is refused, returns the number placed."""
    model = Model()
    book = model.books[0]
    book.bound, book.feed, book.instr = True, 0, 1
    for seq, order_id in enumerate(order_ids, 1):
        model.event(0, ADD, BID, 1, seq, order_id, 100, 1)
        if model.book_cnt[0][BOOK_FULL]:
            return seq - 1
    raise RuntimeError('ran out of order IDs before the table filled')


def main():
    rng = random.Random(2611)
    sequential = fill(range(1 << 20))
    uniform = fill(rng.getrandbits(64) for _ in range(1 << 20))
    print(f'sequential IDs from 0:    {sequential} orders placed before the first FULL')
    print(f'uniform random 64-bit IDs: {uniform} orders placed before the first FULL')


if __name__ == '__main__':
    main()
