# ============================================================================
# seeding.py : run seed and named stimulus generators
# ============================================================================

import os
import random

SEED_VARIABLES = ("RDQ_SEED", "COCOTB_RANDOM_SEED")
DEFAULT_SEED   = 1


def seed_origin():
    for variable in SEED_VARIABLES:
        if os.environ.get(variable, "").strip():
            return variable
    return "default"


def run_seed():
    origin = seed_origin()
    return DEFAULT_SEED if origin == "default" else int(os.environ[origin])


# Every stream mixes its own key with the run seed, so that streams of one run
# differ from each other and every stream changes with the run seed.
def seed_key(key):
    return f"{key}/{run_seed()}"


def seeded(key, log=None):
    if log is not None:
        log.info(f"SEED stream={key} run={run_seed()} from={seed_origin()}")
    return random.Random(seed_key(key))
