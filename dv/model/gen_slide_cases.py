from gen_cases import *  # noqa: F401,F403

SLIDE_CASES = []
