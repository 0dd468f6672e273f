"""Random frames of planted errors for the traffic tests."""

import numpy as np

from model import channel
from model.top_model import frame_beats

from codes import encode
from tb import random_message


def random_frame(bench, index, fields, tag, max_errors=None, strong=20):
    """One frame of profile ``index`` with up to t weak symbol errors per codeword."""
    rng = bench.rng
    generator = np.random.default_rng(rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2
    llrs = []
    for _ in range(fields.depth):
        codeword = encode(fields, random_message(rng, fields.k))
        errors = rng.randrange((t if max_errors is None else max_errors) + 1)
        positions = generator.choice(fields.n, errors, replace=False) if errors else []
        llrs.append(channel.plant_errors(channel.clean_llrs(codeword, strong), codeword, positions, generator,
                                         magnitude=2))
    return frame_beats(llrs, tag=tag, profile=index)
