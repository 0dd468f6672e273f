"""Bounds of the escalation placement computation."""

from model import placement_run


def test_no_escalation_never_stalls():
    result = placement_run.run(20, 256, 0.0, (4000,), seed=1)
    assert result["either"] == 0 and result["escalations"] == 0


def test_every_word_escalating_fills_the_queue():
    result = placement_run.run(20, 64, 1.0, (4000,), seed=1)
    assert result["queue_filled"] == 20 and result["request_held"] == 20


def test_long_passes_stall_every_trial():
    result = placement_run.run(20, 512, 0.25, (20000,), seed=1)
    assert result["either"] == 20
