"""Unit tests of the error management unit with three channels."""

from test_emu import (  # noqa: F401
    counters_and_log,
    counters_clear,
    counters_saturate,
    covered_state_log,
    escalation_record_log,
    fence_and_deferred_entries,
    log_unread_and_lost,
    selftest_safe_state,
    selftest_schedule,
    split_mode,
    voting_counters_and_log,
    voting_selftest_walk,
)
