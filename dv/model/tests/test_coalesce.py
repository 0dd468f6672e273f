"""RECORD coalescing model on hand-worked cases from the Interrupts section."""

import pytest

from model.coalesce import IRQ_COAL_COUNT, IRQ_COAL_TIME, RecordCoalescing


def rises(trace):
    edges = sorted(trace)
    return [e for e in edges if trace[e] and not trace.get(e - 1, 0)]


def falls(trace):
    edges = sorted(trace)
    return [e for e in edges if not trace[e] and trace.get(e - 1, 0)]


def test_reset_values_one_event_per_record():
    model = RecordCoalescing()
    trace = model.run(0, 100, responses={10: 1, 30: 1}, clears=[20])
    assert rises(trace) == [14, 34]
    assert falls(trace) == [20]
    assert [e.check for e in model.events] == [10, 30]


def test_count_reached():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 3)]})
    trace = model.run(1, 200, responses={10: 1, 20: 1, 30: 1, 40: 1, 50: 1, 60: 1, 70: 1})
    assert rises(trace) == [34]
    assert [e.check for e in model.events] == [30, 60]
    assert model.pending == [70]


def test_zero_count_acts_as_one():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 0x10000)]})
    assert model.count_limit == 0
    trace = model.run(1, 40, responses={10: 1})
    assert rises(trace) == [14]


def test_time_reached_from_oldest():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 100), (IRQ_COAL_TIME, 50)]})
    trace = model.run(1, 300, responses={10: 1, 40: 1, 100: 1}, clears=[70])
    assert [(e.check, e.records, e.by_time) for e in model.events] == [(60, 2, True), (150, 1, True)]
    assert rises(trace) == [64, 154]


def test_count_and_time_in_one_cycle_make_one_event():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 3), (IRQ_COAL_TIME, 40)]})
    trace = model.run(1, 200, responses={10: 1, 30: 1, 50: 1, 100: 1})
    first = model.events[0]
    assert (first.check, first.records, first.by_count, first.by_time) == (50, 3, True, True)
    # the count is empty after it, so the next record starts its own time
    assert [e.check for e in model.events] == [50, 140]
    assert rises(trace) == [54]


def test_clear_in_the_event_cycle_keeps_the_bit():
    for record, expected in ((10, 0), (11, 1), (12, 1)):
        model = RecordCoalescing()
        trace = model.run(0, 40, responses={record: 1}, clears=[15])
        assert trace[40] == expected, record


def test_register_write_applies_from_the_next_edge():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 8)]})
    trace = model.run(1, 100, responses={10: 1, 20: 1, 30: 1}, writes={50: [(IRQ_COAL_COUNT, 2)]})
    assert [e.check for e in model.events] == [51]
    assert rises(trace) == [55]

    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 100), (IRQ_COAL_TIME, 1000)]})
    trace = model.run(1, 400, writes={300: [(IRQ_COAL_TIME, 100)]}, responses={10: 1})
    assert rises(trace) == [305]

    # 0 turns the time rule off
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 100), (IRQ_COAL_TIME, 50)]})
    trace = model.run(1, 400, writes={20: [(IRQ_COAL_TIME, 0)]}, responses={10: 1})
    assert rises(trace) == [] and model.pending == [10]


def test_reset_empties_the_count():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 3)]})
    model.run(1, 40, responses={10: 1, 20: 1})
    assert len(model.pending) == 2
    model.reset()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 3)]})
    trace = model.run(1, 100, responses={10: 1, 20: 1, 30: 1})
    assert rises(trace) == [34]


def test_every_edge_must_be_stepped():
    model = RecordCoalescing()
    model.step(5)
    with pytest.raises(ValueError):
        model.step(7)
