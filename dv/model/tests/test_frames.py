"""Feed frames and the feed handler's decode."""

from lh_model.frames import (
    MSG_BYTES,
    WORST_PAYLOAD,
    build_frame,
    decode_frame,
    wire_cycles,
)


def test_worst_case_frame_sizes():
    frame = build_frame(range(1000, 1032), feed=0, line=0)
    # Ethernet 14 + IPv4 20 + UDP 8 + 1,024 payload
    assert len(frame.data) == 14 + 20 + 8 + WORST_PAYLOAD
    # plus FCS, preamble and gap: 1,090 wire bytes, about 2.87 M frames/s at 25 Gb/s
    assert frame.wire_bytes == 1090
    assert abs(25e9 / 8 / frame.wire_bytes - 2.867e6) < 1e3
    assert abs(wire_cycles(frame) - 116.27) < 0.01


def test_end_offsets_are_last_bytes():
    frame = build_frame([5, 6, 7], feed=1, line=1, port=3)
    data = frame.data
    msgs = decode_frame(data)
    assert [m.seq for m in msgs] == [5, 6, 7]
    assert all(m.feed == 1 and m.line == 1 for m in msgs)
    for index, msg in enumerate(msgs):
        start = msg.end_off - MSG_BYTES + 1
        assert start == 42 + index * MSG_BYTES
        # the message's own sequence number sits at bytes 4..7 of the message
        assert int.from_bytes(data[start + 4 : start + 8], "little") == msg.seq
    assert msgs[-1].end_off == len(data) - 1


def test_sequence_wraps_in_32_bits():
    msgs = decode_frame(build_frame([0xFFFF_FFFF, 0x1_0000_0000], 0, 0).data)
    assert [m.seq for m in msgs] == [0xFFFF_FFFF, 0]
