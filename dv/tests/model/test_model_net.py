"""Model self-tests: CRC, checksums and key hashes against hand-computed values."""

import random
import sys
import zlib
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import amb_net as N  # noqa: E402
from model import AmbModel  # noqa: E402
from model import amb_layout as L  # noqa: E402


def test_fcs_check_value():
    assert N.fcs(b"123456789") == bytes([0x26, 0x39, 0xF4, 0xCB])
    frame = N.with_fcs(b"123456789")
    assert N.fcs_ok(frame)
    assert not N.fcs_ok(frame[:-1] + bytes([frame[-1] ^ 1]))
    assert N.poisoned_fcs(b"123456789") == bytes([0xD9, 0xC6, 0x0B, 0x34])


def test_fcs_residue_of_whole_frame():
    data = bytes(range(60))
    assert zlib.crc32(N.with_fcs(data)) & 0xFFFFFFFF == 0x2144DF1C


def test_ones_complement_sum_rfc1071():
    data = bytes([0x00, 0x01, 0xF2, 0x03, 0xF4, 0xF5, 0xF6, 0xF7])
    assert N.oc_sum(data) == 0xDDF2
    assert N.internet_checksum(data) == 0x220D
    assert N.oc_sum(b"\x01") == 0x0100
    assert N.oc_sum(b"\x01", start_odd=True) == 0x0001


def test_ipv4_header_checksum():
    hdr = bytes.fromhex("450000730000400040110000c0a80001c0a800c7")
    assert N.internet_checksum(hdr) == 0xB861
    built = N.ipv4_header(0xC0A80001, 0xC0A800C7, 0x73 - 20, ident=0, ttl=64)
    assert built[10:12] == bytes([0xB8, 0x61])
    assert N.oc_sum(built) == 0xFFFF


def test_incremental_checksum_hand_values():
    # ~0x1234 = 0xEDCB, plus 0x0100 is 0xEECB, complement 0x1134
    assert N.patch_sum([(10, 0x01)]) == 0x0100
    assert N.patch_sum([(11, 0x01)]) == 0x0001
    assert N.incremental_checksum(0x1234, 0x0100) == 0x1134
    # ~0x0100 + 0x0100 = 0xFFFF, so the new checksum is zero
    assert N.incremental_checksum(0x0100, 0x0100) == 0x0000
    # end-around carry: 0xFFFF + 0x0002 = 0x0002
    assert N.oc_add(0xFFFF, 0x0002) == 0x0002


def test_incremental_matches_full_recompute():
    rng = random.Random(5)
    for _ in range(200):
        data = bytearray(rng.randrange(256) for _ in range(40))
        lo = rng.randrange(0, 30)
        width = rng.randrange(1, 9)
        width = min(width, 40 - lo)
        for i in range(lo, lo + width):
            data[i] = 0
        stored = N.internet_checksum(data)
        patch = [(lo + i, rng.randrange(256)) for i in range(width)]
        for off, b in patch:
            data[off] = b
        new = N.incremental_checksum(stored, N.patch_sum(patch))
        full = N.internet_checksum(data)
        # both zeros of ones' complement are the same checksum
        assert new == full or {new, full} == {0, 0xFFFF}


def row_from_spec(t, seed, i):
    p = 0x2B7 if t == 0 else 0x1C9
    for _ in range(i):
        p = ((p << 1) & 0x3FF) | (((p >> 9) ^ (p >> 6)) & 1)
    q = 0
    for j in range(10):
        q |= ((seed >> ((i + 3 * j) % 32)) & 1) << j
    return p ^ q


def bucket_from_spec(t, seed, key72):
    h = 0
    for i in range(72):
        if (key72 >> i) & 1:
            h ^= row_from_spec(t, seed, i)
    return h


def test_hash_hand_values():
    assert N.bucket(0, 0, 0) == 0
    assert N.bucket(0, 0, 1) == 0x2B7
    assert N.bucket(1, 0, 1) == 0x1C9
    # P(1): 0x2B7 shifted left is 0x16E, feedback bit9 ^ bit6 = 1 ^ 0
    assert N.bucket(0, 0, 2) == 0x16F
    assert N.bucket(0, 0, 3) == 0x2B7 ^ 0x16F
    # seed bit 0 reaches Q(0) bit 0 and Q(32) bit 0
    assert N.bucket(0, 1, 1) == 0x2B6
    assert N.bucket(0, 1, 1 << 32) == row_from_spec(0, 0, 32) ^ 1
    # seed bit 3 reaches Q(0) bit 1
    assert N.bucket(0, 8, 1) == 0x2B7 ^ 0x2


def test_hash_matches_spec_code():
    rng = random.Random(7)
    for _ in range(300):
        t = rng.randrange(2)
        seed = rng.getrandbits(32)
        key = rng.getrandbits(72)
        assert N.bucket(t, seed, key) == bucket_from_spec(t, seed, key)


def test_model_hash_uses_seed_registers():
    model = AmbModel()
    key = (0x12 << 64) | 0x0123456789ABCDEF
    assert model.hash_bucket(0, key) == bucket_from_spec(0, 0, key)
    assert not model.reg_write(L.REG_HASH_SEED1, 0xDEADBEEF)
    assert model.hash_bucket(1, key) == bucket_from_spec(1, 0xDEADBEEF, key)


def test_udp_frame_checksums():
    frame = N.udp_frame(0xE0000001, 5000, b"hello world", vlan=7)
    assert N.fcs_ok(frame)
    sums = N.check_order_checksums(frame[:-4])
    assert sums == {"ip_ok": True, "udp_ok": True}
    broken = bytearray(frame[:-4])
    broken[18 + 20 + 8] ^= 0xFF
    assert N.check_order_checksums(bytes(broken)) == {"ip_ok": True, "udp_ok": False}
    broken[18 + 8] ^= 0x01
    assert N.check_order_checksums(bytes(broken))["ip_ok"] is False
