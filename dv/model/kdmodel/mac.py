# MAC frames and A-MPDU handling

import struct

from scapy.layers.dot11 import Dot11, Dot11FCS, Dot11QoS
from scapy.packet import Raw

from . import coding

DELIMITER_SIGNATURE = 0x4E


def mac_bytes(text):
    return bytes(int(part, 16) for part in text.split(":"))


def data_frame(receiver, transmitter, payload, sequence=0):
    """QoS data MPDU with FCS, built by scapy."""
    frame = Dot11FCS(type=2, subtype=8, addr1=receiver, addr2=transmitter, addr3=transmitter,
                     SC=sequence << 4) / Dot11QoS(TID=0) / Raw(payload)
    return bytes(frame)


def ack_frame(receiver):
    return bytes(Dot11FCS(type=1, subtype=13, addr1=receiver))


def s1g_beacon(source, timestamp, payload=b""):
    """S1G Beacon extension frame (type 3, subtype 1) with FCS."""
    frame_control = bytes((0x1C, 0x00))
    body = frame_control + struct.pack("<H", 0) + mac_bytes(source)
    body += struct.pack("<I", timestamp & 0xFFFFFFFF) + bytes((0,)) + payload
    return body + coding.fcs(body)


def frame_with_length(receiver, transmitter, total_length, sequence=0, fill=0x30):
    """QoS data MPDU of exactly total_length bytes, FCS included."""
    header_length = len(bytes(Dot11(type=2, subtype=8) / Dot11QoS()))
    payload_length = total_length - header_length - 4
    if payload_length < 0:
        raise ValueError("frame too short for a QoS data header")
    payload = bytes((fill + i) & 0xFF for i in range(payload_length))
    frame = data_frame(receiver, transmitter, payload, sequence)
    assert len(frame) == total_length
    return frame


def reverse_byte(value):
    return int(f"{value:08b}"[::-1], 2)


def delimiter(length, eof=False):
    # Length bits 13:12 sit in bits 2-3 and bits 11:0 in bits 4-15; c7 of the CRC is sent first
    word = (int(eof) & 1) | (((length >> 12) & 3) << 2) | ((length & 0xFFF) << 4)
    first = struct.pack("<H", word)
    return first + bytes((reverse_byte(coding.delimiter_crc(first)), DELIMITER_SIGNATURE))


def build_ampdu(mpdus, capacity, eof_single=True):
    """Pack MPDUs into an A-MPDU of exactly capacity bytes, with EOF padding."""
    out = bytearray()
    for index, mpdu in enumerate(mpdus):
        eof = eof_single and len(mpdus) == 1
        out += delimiter(len(mpdu), eof) + mpdu
        if index < len(mpdus) - 1 or capacity - len(out) >= 4:
            out += bytes(-len(out) % 4)
    if len(out) > capacity:
        raise ValueError("MPDUs do not fit")
    while capacity - len(out) >= 4:
        out += delimiter(0, True)
    out += bytes(capacity - len(out))
    return bytes(out)


def delimiter_valid(word):
    return (len(word) == 4 and word[3] == DELIMITER_SIGNATURE
            and reverse_byte(coding.delimiter_crc(word[:2])) == word[2])


def parse_ampdu(psdu):
    """Return (index, resync, fcs_ok, truncated, mpdu) tuples in air order."""
    found = []
    offset = 0
    resync = False
    index = 0
    while offset + 4 <= len(psdu):
        word = psdu[offset:offset + 4]
        if not delimiter_valid(word):
            resync = True
            offset += 4
            continue
        value = struct.unpack("<H", word[:2])[0]
        eof = value & 1
        length = (((value >> 2) & 3) << 12) | ((value >> 4) & 0xFFF)
        if length == 0:
            if eof:
                break
            offset += 4
            continue
        if offset + 4 + length > len(psdu):
            # A length that runs past the PSDU closes the MPDU as truncated
            found.append((index, resync, False, True, psdu[offset + 4:]))
            break
        mpdu = psdu[offset + 4:offset + 4 + length]
        found.append((index, resync, coding.fcs_ok(mpdu), False, mpdu))
        index += 1
        resync = False
        offset += 4 + length + (-length % 4)
    return found


def first_delimiter_eof(psdu):
    """True if the A-MPDU opens with a valid delimiter of nonzero length whose EOF bit is set."""
    word = psdu[:4]
    if not delimiter_valid(word):
        return False
    value = struct.unpack("<H", word[:2])[0]
    return bool(value & 1) and (value >> 2) != 0


def receiver_address_check(mpdu, own_address):
    """True if the early RA filter lets the frame through."""
    if len(mpdu) < 10:
        return True
    version = mpdu[0] & 3
    frame_type = (mpdu[0] >> 2) & 3
    if version != 0 or frame_type == 3:
        return True
    receiver = mpdu[4:10]
    return receiver == own_address or bool(receiver[0] & 1)
