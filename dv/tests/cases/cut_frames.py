#!/usr/bin/env python3
# ============================================================================
# cut_frames.py: frame sets of the cut-frame tests
# ============================================================================
"""Writes the frame sets of the cut-frame tests, one text file per set, in the
format of ptp_frames.py."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

# pylint: disable=wrong-import-position
from ptp_frames import (EVENT_PORT, EVENT_TYPES, HOST_IP4, HOST_IP6, PTP_IP4, PTP_IP6, TPID_CTAG,
                        TYPE_NAMES, l2_frame, ptp_message, tagged, udp4_frame, with_fcs,
                        write_sets)
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

# frame bytes of the trailers of the long UDP/IPv6 frames
TRAILER_FIRST = 106
TRAILER_LAST = 150


# ----------------------------------------------------------------------------
# Layouts
# ----------------------------------------------------------------------------
def udp6_tagged(message, extra, tpids):
    """UDP/IPv6 frame whose extra bytes after the message end in the trailer 0x1234."""
    filler = bytes((0x60 + k) & 0xFF for k in range(max(0, extra - 2)))
    tail = (filler + b"\x12\x34")[-extra:] if extra else b""
    packet = IPv6(src=HOST_IP6, dst=PTP_IP6, hlim=1) / UDP(sport=EVENT_PORT, dport=EVENT_PORT)
    frame = bytes(tagged("33:33:00:00:01:81", list(tpids), 0x86DD) / packet / Raw(message + tail))
    return frame + bytes(max(0, 60 - len(frame)))


def udp4_tagged(message, tpids):
    if not tpids:
        return udp4_frame(message)
    packet = IP(src=HOST_IP4, dst=PTP_IP4, ttl=1) / UDP(sport=EVENT_PORT, dport=EVENT_PORT)
    frame = bytes(tagged("01:00:5e:00:01:81", list(tpids), 0x0800) / packet / Raw(message))
    return frame + bytes(max(0, 60 - len(frame)))


# ----------------------------------------------------------------------------
# Frame sets
# ----------------------------------------------------------------------------
def set_cut_long():
    """UDP/IPv6 Sync frames, untagged and with one tag, whose trailer starts at each frame byte
    from TRAILER_FIRST on. The tests end them early."""
    frames = []
    for label, tpids in (("", ()), ("_vlan", (TPID_CTAG,))):
        udp = 14 + 4 * len(tpids) + 40
        for trailer in range(TRAILER_FIRST, TRAILER_LAST + 1):
            extra = trailer + 2 - udp - 8 - 44
            if extra < 2:
                continue
            message = ptp_message(0, seq_id=0xC00 + trailer, correction=0x0000_0011_2233_0000 + trailer)
            frames.append((f"cut{label}_t{trailer}", with_fcs(udp6_tagged(message, extra, tpids))))
    return frames


def set_cut_next():
    """Whole event frames of every class, untagged and with one tag, each messageType with a
    correctionField and trailer of its own."""
    frames = []
    for label, tpids in (("", ()), ("vlan_", (TPID_CTAG,))):
        for index, msg_type in enumerate(EVENT_TYPES):
            kind = TYPE_NAMES[msg_type]
            seq = 0xD00 + 16 * len(tpids) + index
            correction = 0x0000_0A00_0000_1357 * (index + 1) + 0x100 * len(tpids)
            message = ptp_message(msg_type, seq_id=seq, domain=5 + index, correction=correction)
            # udp6_ and vlan_ names make the testbench demand a good UDP checksum in and out
            frames.append((f"{label}udp6_next_{kind}", with_fcs(udp6_tagged(message, 2 + (index & 1), tpids))))
            frames.append((f"{label}udp4_next_{kind}", with_fcs(udp4_tagged(message, tpids))))
            frames.append((f"{label}l2_next_{kind}", with_fcs(l2_frame(message, len(tpids)))))
    return frames


SETS = {
    "cut_long": set_cut_long,
    "cut_next": set_cut_next,
}


def main():
    write_sets(SETS, __doc__)


if __name__ == "__main__":
    main()
