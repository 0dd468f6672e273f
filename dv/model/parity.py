"""Memory parity errors on the hard path: the outcome of each memory's rule and PARITY_ERRORS."""

from .top_model import IRQ_PARITY

# What a memory does after the first failing read of a word
READ_AGAIN = "read again"
RUN_AGAIN = "run again"

# The ring of short words is part of the hard word buffer and follows its rule.
RULES = {
    "frame buffer": READ_AGAIN,
    "combining slot": READ_AGAIN,
    "Chien header": READ_AGAIN,
    "hard word buffer": RUN_AGAIN,
    "hard word ring": RUN_AGAIN,
}

# Failing reads of one flip that stays in a memory word until the word is
# written again. A read again meets the flip a second time. The second run of
# a word reads the retention store instead of the hard word buffer, so a flip
# there fails one read.
READS_PER_FLIP = {
    "frame buffer": 2,
    "combining slot": 2,
    "Chien header": 2,
    "hard word buffer": 1,
    "hard word ring": 1,
}


def count_flips(model, memory, words):
    """Every read that returns an error counts, also when reads of other memories fail in the same cycle."""
    if words:
        model.stats["PARITY_ERRORS"] += READS_PER_FLIP[memory] * words
        model.irq_status |= IRQ_PARITY


def read_errors(model, word, memory, errors):
    """The word after ``errors`` failing reads (1 or 2) in ``memory``, each counted in PARITY_ERRORS.

    For a read again, one error leaves the word as it was and a second
    poisons it with path hard. For the hard word buffer, the first error
    runs the word again from the retention store with the retried flag, and
    an error in that second run (a read of the retention store) poisons it
    with the retried flag kept. A poisoned word is never escalated, and its
    slot holds what the hard path writes for a FAILED word, from the data as
    read.
    """
    if memory not in RULES:
        raise ValueError(f"no parity rule for the {memory}")
    if errors not in (1, 2):
        raise ValueError(f"{errors} failing reads: a word meets one or two")
    model.stats["PARITY_ERRORS"] += errors
    model.irq_status |= IRQ_PARITY
    if RULES[memory] == READ_AGAIN:
        if errors == 2:
            model.mark_poisoned(word)
        return
    if errors == 1:
        model.mark_retried(word)
    else:
        model.mark_poisoned(word, retried=True)


def stored_flip(model, word, memory):
    """The word after one flip in ``memory`` that stays until the word is written again."""
    read_errors(model, word, memory, READS_PER_FLIP[memory])
