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
    assert [e.set_edge for e in model.events] == [14, 34]


def test_count_reached():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 3)]})
    trace = model.run(1, 200, responses={10: 1, 20: 1, 30: 1, 40: 1, 50: 1, 60: 1, 70: 1})
    assert rises(trace) == [34]
    assert [e.set_edge for e in model.events] == [34, 64]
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
    assert [(e.set_edge, e.records, e.by_time) for e in model.events] == [(64, 2, True), (154, 1, True)]
    assert rises(trace) == [64, 154]


def test_record_on_the_edge_after_the_time_rule_opens_the_next_count():
    for second, expected in ((60, [(64, 2)]), (61, [(64, 1), (115, 1)])):
        model = RecordCoalescing()
        model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 100), (IRQ_COAL_TIME, 50)]})
        model.run(1, 200, responses={10: 1, second: 1})
        assert [(e.set_edge, e.records) for e in model.events] == expected, second


def test_count_and_time_in_one_cycle_make_one_event():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 3), (IRQ_COAL_TIME, 40)]})
    trace = model.run(1, 200, responses={10: 1, 30: 1, 50: 1, 100: 1})
    first = model.events[0]
    assert (first.set_edge, first.records, first.by_count, first.by_time) == (54, 3, True, True)
    # the count is empty after it, so the next record starts its own time
    assert [e.set_edge for e in model.events] == [54, 144]
    assert rises(trace) == [54]


def test_clear_in_the_event_cycle_keeps_the_bit():
    for record, expected in ((10, 0), (11, 1), (12, 1)):
        model = RecordCoalescing()
        trace = model.run(0, 40, responses={record: 1}, clears=[15])
        assert trace[40] == expected, record


def test_lowered_register_sets_record_two_edges_after_the_write():
    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 8)]})
    trace = model.run(1, 100, responses={10: 1, 20: 1, 30: 1}, writes={50: [(IRQ_COAL_COUNT, 2)]})
    assert [e.set_edge for e in model.events] == [52]
    assert rises(trace) == [52]

    model = RecordCoalescing()
    model.run(0, 0, writes={0: [(IRQ_COAL_COUNT, 100), (IRQ_COAL_TIME, 1000)]})
    trace = model.run(1, 400, writes={300: [(IRQ_COAL_TIME, 100)]}, responses={10: 1})
    assert rises(trace) == [302]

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
