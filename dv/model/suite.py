# Reference model checks, run under pytest rather than a simulator
PYTEST = ["tests"]
SIMS = ["poppy"]
TIMEOUT_S = 900
