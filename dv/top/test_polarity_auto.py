import pyuvm

import test_frame
import test_gating
import test_stream
import test_trace
from env.polarity import BUSY, SHORT_LOCK

# The marker latency, input ready and agreement tests again with automatic polarity in every
# zone. BUSY tests every valid frame and flips on every wrong one for the whole scan, so the
# test, the update and the in-band vector work in every frame. The agreement tests keep a lock
# phase of 24 frames, after which gating learns as usual.


@pyuvm.test()
class test_marker_latency_auto(test_frame.test_marker_latency):
    auto_polarity = BUSY


@pyuvm.test()
class test_latency_order8_auto(test_gating.test_latency_order8):
    auto_polarity = BUSY


@pyuvm.test()
class test_latency_short_frames_auto(test_trace.test_latency_short_frames):
    auto_polarity = BUSY


@pyuvm.test()
class test_two_closes_after_block_end_auto(test_trace.test_two_closes_after_block_end):
    auto_polarity = BUSY


@pyuvm.test()
class test_ready_rule_auto(test_stream.test_ready_rule):
    auto_polarity = BUSY


@pyuvm.test()
class test_ready_rule_order8_auto(test_stream.test_ready_rule_order8):
    auto_polarity = BUSY


@pyuvm.test()
class test_gate_agreement_auto(test_frame.test_gate_agreement):
    auto_polarity = SHORT_LOCK


@pyuvm.test()
class test_gated_full_rate_auto(test_gating.test_gated_full_rate):
    auto_polarity = SHORT_LOCK
