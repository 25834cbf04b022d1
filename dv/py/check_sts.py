#!/usr/bin/env python3
"""STS keystream and chips of the reference model against cryptography's AES-CTR"""

import random
import sys

import galois
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

import check_coding
import model_cli
import tally

SEGMENTS = {0: 1, 1: 2, 2: 4}
GAP = 512
POSITIONS = 4096
SPACING = 8

TALLY = tally.Tally()
check = TALLY.check


def key_bytes(words):
    """Key from D_STS_KEY0..3: byte 0 is KEY3 bits 31:24."""
    return b"".join(words[i].to_bytes(4, "big") for i in (3, 2, 1, 0))


def iv_bytes(words):
    """IV from D_STS_IV0..2: byte 0 is IV2 bits 31:24."""
    return b"".join(words[i].to_bytes(4, "big") for i in (2, 1, 0))


def ctr_stream(key_words, iv_words, length):
    encryptor = Cipher(algorithms.AES(key_bytes(key_words)), modes.CTR(iv_bytes(iv_words) + b"\0" * 4)).encryptor()
    return encryptor.update(b"\0" * length) + encryptor.finalize()


def sts_fields(key_words, iv_words, mode=1, segments=2):
    fields = dict(sts_mode=mode, sts_segments=segments)
    fields.update({f"sts_key{i}": hex(w) for i, w in enumerate(key_words)})
    fields.update({f"sts_iv{i}": hex(w) for i, w in enumerate(iv_words)})
    return fields


def python_sts(stream, segments):
    """Gaps and pulses built from a keystream, bits read byte 0 first, MSB first."""
    chips = []
    for seg in range(segments):
        chips += [0] * GAP
        for p in range(POSITIONS):
            m = seg * POSITIONS + p
            bit = (stream[m // 8] >> (7 - m % 8)) & 1
            chips += [1 if bit else -1] + [0] * (SPACING - 1)
    return chips + [0] * GAP


def chip_list(text):
    lookup = {"+": 1, "-": -1, "0": 0}
    return [lookup[c] for c in text]


def main():
    rng = random.Random(4242)

    # Single blocks against the FIPS-197 vector and cryptography's ECB
    fips = model_cli.run("aes", "000102030405060708090a0b0c0d0e0f", "00112233445566778899aabbccddeeff")
    check(fips == "69c4e0d86a7b0430d8cdb78070b4c55a", f"FIPS-197 C.1 vector: {fips}")
    pairs = [(bytes(rng.randrange(256) for _ in range(16)), bytes(rng.randrange(256) for _ in range(16)))
             for _ in range(20)]
    blocks = model_cli.run_batch([f"aes {k.hex()} {b.hex()}" for k, b in pairs])
    ecb_ok = True
    for (key, block), out in zip(pairs, blocks):
        encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
        ecb_ok &= out == (encryptor.update(block) + encryptor.finalize()).hex()
    check(ecb_ok, f"{len(pairs)} random blocks equal cryptography's AES")

    # Keys and IVs as register words, with the edges of the byte order
    settings = [
        ([0, 0, 0, 0], [0, 0, 0]),
        ([0xFFFFFFFF] * 4, [0xFFFFFFFF] * 3),
        ([0x0C0D0E0F, 0x08090A0B, 0x04050607, 0x00010203], [0x08090A0B, 0x04050607, 0x00010203]),
        ([0x000000FF, 0, 0, 0xFF000000], [0x00000001, 0, 0x80000000]),
    ]
    settings += [([rng.getrandbits(32) for _ in range(4)], [rng.getrandbits(32) for _ in range(3)]) for _ in range(6)]

    # All 128 blocks of four segments, and the shorter streams as prefixes
    print(f"keystream of {len(settings)} keys and IVs over four segments")
    lines = []
    for key_words, iv_words in settings:
        for segments in (2, 1, 0):
            lines.append("sts-keystream " + model_cli.desc_words(sts_fields(key_words, iv_words, 1, segments)))
    streams = model_cli.run_batch(lines)
    stream_ok = True
    prefix_ok = True
    for n, (key_words, iv_words) in enumerate(settings):
        full, two, one = (bytes.fromhex(t) for t in streams[3 * n:3 * n + 3])
        expected = ctr_stream(key_words, iv_words, 128 * 16)
        if full != expected:
            first = next((i for i in range(min(len(full), len(expected))) if full[i] != expected[i]), None)
            print(f"  key {key_words} iv {iv_words}: {len(full)} bytes, first difference at byte {first}")
        stream_ok &= full == expected
        prefix_ok &= two == expected[:1024] and one == expected[:512]
    check(stream_ok, "keystream equals AES-CTR with counter block IV || 00000000")
    check(prefix_ok, "one and two segments take the first 32 and 64 blocks")

    # STS chips built from cryptography's stream
    print("STS chips of every segment count")
    chips_ok = True
    for key_words, iv_words in settings[:4]:
        for code, segments in SEGMENTS.items():
            for mode in (1, 2):
                text = model_cli.run("sts-chips", model_cli.desc_words(sts_fields(key_words, iv_words, mode, code)))
                expected = python_sts(ctr_stream(key_words, iv_words, 512 * segments), segments)
                chips_ok &= chip_list(text) == expected
                chips_ok &= len(expected) == 32768 * segments + 512 * (segments + 1)
    check(chips_ok, "STS chips equal the construction from the AES-CTR stream")
    off = model_cli.run("sts-chips", model_cli.desc_words(sts_fields(*settings[4], 0, 2)))
    check(off == "", "no STS chips with D_STS.MODE 0")

    # Whole frames against the independent frame build
    field = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
    rs = galois.ReedSolomon(63, 55, field=field, alpha=field(2), c=1)
    frames = 12
    print(f"{frames} frames with an STS against an independent build")
    frame_ok = True
    layout_ok = True
    rmarker_ok = True
    for n in range(frames):
        key_words, iv_words = settings[n % len(settings)]
        mode = 1 + n % 2
        code = (n // 2) % 3
        length = [0, 2, 42, rng.randint(5, 200)][n % 4]
        fields = dict(timing=1, preamble_len=rng.randint(16, 40), psdu_len=length, auto_hdr=int(length >= 5),
                      tag_id=rng.randrange(65536), seq=rng.randrange(256), sym_len=rng.randrange(3),
                      burst_mode=rng.randrange(2), code_index=rng.randrange(18), sfd=rng.randint(1, 255),
                      scr_seed=rng.randint(1, 0x7FFF))
        fields.update(sts_fields(key_words, iv_words, mode, code))
        txbuf = bytes(rng.randrange(256) for _ in range(1024))
        chips, rmarker, layout = model_cli.frame_chips(dict(fields, txbuf=txbuf.hex()))
        segments = SEGMENTS[code]
        sts = python_sts(ctr_stream(key_words, iv_words, 512 * segments), segments)
        expected = check_coding.python_frame(fields, txbuf, rs, field, sts)
        if chips != expected:
            print(f"  frame {n} differs: mode {mode}, segments {segments}, PSDU {length}")
        frame_ok &= chips == expected

        # Section order and sizes of the frame format table
        head = 508 * (fields["preamble_len"] + 8)
        order = [name for name, _, _ in layout]
        wanted = ["preamble", "SFD"] + (["STS"] if mode == 1 else []) + ["PHR"] + (["payload"] if length else [])
        wanted += ["STS"] if mode == 2 else []
        span = model_cli.section_span(layout, "STS")
        layout_ok &= order == wanted and span is not None and span[1] - span[0] == len(sts)
        layout_ok &= span is not None and (span[0] == head if mode == 1 else span[1] == len(chips))
        rmarker_ok &= rmarker == head and (mode != 1 or (chips[head:head + GAP] == [0] * GAP and chips[head + GAP]))
    check(frame_ok, "frame chips with an STS equal the independent build")
    check(layout_ok, "STS section placed by D_STS.MODE with the table's chip count")
    check(rmarker_ok, "RMARKER is the first chip after the SFD")

    return TALLY.summary()


if __name__ == "__main__":
    sys.exit(main())
