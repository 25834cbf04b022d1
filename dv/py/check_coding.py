#!/usr/bin/env python3
"""Coding chain of the reference model against outside implementations"""

import random
import sys

import galois
import numpy as np
import reedsolo

import model_cli
import tally

TALLY = tally.Tally()
check = TALLY.check


def crc16_kermit(data):
    crc = 0
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0x8408 if crc & 1 else crc >> 1
    return crc


def conv_reference(symbols):
    bits = [(s >> b) & 1 for s in symbols for b in range(6)] + [0] * 6
    history = [0] * 7
    out = []
    for u in bits:
        history = [u] + history[:6]
        v = sum(bit << (6 - k) for k, bit in enumerate(history))
        out.append(bin(v & 0o133).count("1") & 1)
        out.append(bin(v & 0o171).count("1") & 1)
    return "".join(str(b) for b in out)


def python_frame(fields, txbuf, rs, field, sts=()):
    """Frame chips built from the frame format alone, RS parity by galois, STS chips given."""
    primitive = [int(p) for p in galois.primitive_polys(2, 7)]
    poly = primitive[fields["code_index"]]
    a = [1] * 7
    while len(a) < 127:
        n = len(a) - 7
        a.append(sum(((poly >> i) & 1) * a[n + i] for i in range(7)) & 1)
    symbol = [c for bit in a for c in ((1 if bit else -1), 0, 0, 0)]
    chips = symbol * fields["preamble_len"]
    for i in range(8):
        sign = -1 if (fields["sfd"] >> i) & 1 else 1
        chips += [sign * c for c in symbol]
    sts_mode = fields.get("sts_mode", 0)
    if sts_mode == 1:
        chips += list(sts)

    # PSDU, packing and blocks
    length = fields["psdu_len"]
    header = fields["auto_hdr"]
    body = (bytes([fields["tag_id"] & 0xFF, fields["tag_id"] >> 8, fields["seq"]]) if header else b"")
    body += txbuf[:max(0, length - 2 - 3 * header)]
    fcs = crc16_kermit(body)
    psdu = body + bytes([fcs & 0xFF, fcs >> 8]) if length else b""
    bits = [(b >> i) & 1 for b in psdu for i in range(8)]
    bits += [0] * (-len(bits) % 6)
    data = [sum(bits[6 * n + i] << i for i in range(6)) for n in range(len(bits) // 6)]
    payload = []
    for first in range(0, len(data), 55):
        block = data[first:first + 55]
        payload += block + [int(x) for x in rs.encode(field(block), output="parity")]
    phr_bits = length | fields["sym_len"] << 10 | fields["burst_mode"] << 12
    phr_bits |= sts_mode << 13 | fields.get("sts_segments", 0) << 15
    phr = [(phr_bits >> (6 * i)) & 63 for i in range(4)]
    phr += [int(x) for x in rs.encode(field(phr), output="parity")]

    # Data symbols with the scrambler running through both sections
    state = fields["scr_seed"]

    def scramble():
        nonlocal state
        out = ((state >> 13) ^ (state >> 14)) & 1
        state = ((state << 1) | out) & 0x7FFF
        return out

    length_l = (512, 128, 32)[fields["sym_len"]]
    sections = [(phr, min(4 * length_l, 512))] + ([(payload, length_l)] if length else [])
    for symbols, ls in sections:
        coded = conv_reference(symbols)
        for n in range(len(coded) // 2):
            g0, g1 = int(coded[2 * n]), int(coded[2 * n + 1])
            word = [0] * ls
            start = g0 * ls // 2
            if fields["burst_mode"] == 0:
                width = ls // 8
                start += scramble() * width
            else:
                width = ls // 4
            for c in range(width):
                word[start + c] = -1 if g1 ^ scramble() else 1
            chips += word
    if sts_mode == 2:
        chips += list(sts)
    return chips


def main():
    rng = random.Random(2026)

    # Random blocks of every length, and the 4-symbol PHR block
    blocks = [[rng.randrange(64) for _ in range(k)] for k in range(1, 56)]
    blocks += [[rng.randrange(64) for _ in range(rng.randint(1, 55))] for _ in range(400)]
    blocks += [[0] * 55, [63] * 55, [1], [0, 0, 0, 0]]
    phr_descs = [dict(psdu_len=p, sym_len=s, burst_mode=b, sts_mode=0, sts_segments=0)
                 for p in (0, 2, 42, 1023) for s in range(3) for b in range(2)]
    phr_descs += [dict(psdu_len=p, sym_len=1, burst_mode=1, sts_mode=m, sts_segments=n)
                  for p in (0, 1023) for m in (1, 2) for n in range(3)]
    print(f"RS parity of {len(blocks)} blocks and {len(phr_descs)} PHRs")
    model = [model_cli.from_hex(t) for t in model_cli.run_batch(["rs-parity " + model_cli.hex_of(b) for b in blocks])]
    phr_lines = model_cli.run_batch(["phr " + model_cli.desc_words(d) for d in phr_descs])

    field = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
    rs_galois = galois.ReedSolomon(63, 55, field=field, alpha=field(2), c=1)
    rs_reedsolo = reedsolo.RSCodec(nsym=8, nsize=63, fcr=1, prim=0x43, generator=2, c_exp=6)

    galois_ok = True
    reedsolo_ok = True
    for block, parity in zip(blocks, model):
        expected = [int(x) for x in rs_galois.encode(field(block), output="parity")]
        galois_ok &= parity == expected
        reedsolo_ok &= parity == list(rs_reedsolo.encode(bytearray(block)))[len(block):]
    check(galois_ok, "RS parity equals galois")
    check(reedsolo_ok, "RS parity equals reedsolo")

    phr_ok = True
    for fields, line in zip(phr_descs, phr_lines):
        bits_text, symbols_text = line.split()
        bits = int(bits_text, 16)
        symbols = model_cli.from_hex(symbols_text)
        expected_bits = fields["psdu_len"] | fields["sym_len"] << 10 | fields["burst_mode"] << 12
        expected_bits |= fields["sts_mode"] << 13 | fields["sts_segments"] << 15
        data = [(expected_bits >> (6 * i)) & 63 for i in range(4)]
        codeword = data + [int(x) for x in rs_galois.encode(field(data), output="parity")]
        phr_ok &= bits == expected_bits and symbols == codeword
        phr_ok &= symbols[4:] == list(rs_reedsolo.encode(bytearray(data)))[4:]
    check(phr_ok, "PHR codeword equals galois and reedsolo")

    # Syndromes of the model's words, computed by galois
    syndrome_ok = True
    for block, parity in zip(blocks[:55], model[:55]):
        word = np.zeros(63, dtype=int)
        word[63 - len(block) - 8:] = block + parity
        syndrome_ok &= not rs_galois.detect(field(word))
    check(syndrome_ok, "galois finds no error in model codewords")

    # CRC
    messages = [b"123456789", b""] + [bytes(rng.randrange(256) for _ in range(rng.randint(1, 1021))) for _ in range(100)]
    print(f"CRC-16/KERMIT of {len(messages)} messages")
    crcs = model_cli.run_batch(["crc16 " + (m.hex() or "") for m in messages])
    check(crcs[0] == "2189", "CRC check value 0x2189")
    check(all(int(c, 16) == crc16_kermit(m) for c, m in zip(crcs, messages)), "CRC equals the bitwise reference")

    # Convolutional code
    sections = [[rng.randrange(64) for _ in range(rng.randint(1, 200))] for _ in range(100)] + [[1], [0]]
    print(f"convolutional code of {len(sections)} sections")
    coded = model_cli.run_batch(["conv " + model_cli.hex_of(s) for s in sections])
    check(all(c == conv_reference(s) for c, s in zip(coded, sections)), "convolutional code equals the reference")

    # PSDU assembly and payload symbols
    print("PSDU and payload symbols")
    psdu_ok = True
    payload_ok = True
    for length, header in [(2, 0), (5, 1), (42, 0), (100, 1), (1023, 1), (1023, 0)]:
        txbuf = bytes(rng.randrange(256) for _ in range(1024))
        fields = dict(psdu_len=length, auto_hdr=header, tag_id=0x1234, seq=0x77, txbuf=txbuf.hex())
        psdu = bytes(model_cli.from_hex(model_cli.run("psdu", model_cli.desc_words(fields))))
        body = (b"\x34\x12\x77" if header else b"") + txbuf[:length - 2 - 3 * header]
        fcs = crc16_kermit(body)
        psdu_ok &= psdu == body + bytes([fcs & 0xFF, fcs >> 8])

        bits = [(b >> i) & 1 for b in psdu for i in range(8)]
        bits += [0] * (-len(bits) % 6)
        data = [sum(bits[6 * n + i] << i for i in range(6)) for n in range(len(bits) // 6)]
        expected = []
        for first in range(0, len(data), 55):
            block = data[first:first + 55]
            expected += block + [int(x) for x in rs_galois.encode(field(block), output="parity")]
        payload_ok &= model_cli.from_hex(model_cli.run("payload", psdu.hex())) == expected
    check(psdu_ok, "PSDU header, buffer bytes and FCS")
    check(payload_ok, "payload symbols equal packing and galois parity")

    # Primitive polynomials and whole frames
    primitive = [int(p) for p in galois.primitive_polys(2, 7)]
    listed = [0x83, 0x89, 0x8F, 0x91, 0x9D, 0xA7, 0xAB, 0xB9, 0xBF, 0xC1, 0xCB, 0xD3, 0xD5, 0xE5, 0xEF, 0xF1, 0xF7, 0xFD]
    check(primitive == listed, "code table lists the 18 primitive polynomials of degree 7 in order")

    frames = 24
    print(f"chips of {frames} frames against an independent build")
    frame_ok = True
    for n in range(frames):
        header = rng.randrange(2)
        length = rng.choice([0, 0, 2, 5, 42, rng.randint(5, 300)])
        if n == frames - 1:
            length = 1023
        if header and 0 < length < 5:
            length = 5
        fields = dict(timing=1, preamble_len=rng.randint(16, 40), psdu_len=length, auto_hdr=header,
                      tag_id=rng.randrange(65536), seq=rng.randrange(256), sym_len=rng.randrange(3),
                      burst_mode=rng.randrange(2), code_index=rng.randrange(18), sfd=rng.randint(1, 255),
                      scr_seed=rng.randint(1, 0x7FFF))
        txbuf = bytes(rng.randrange(256) for _ in range(1024))
        chips, rmarker, _ = model_cli.frame_chips(dict(fields, txbuf=txbuf.hex()))
        expected = python_frame(fields, txbuf, rs_galois, field)
        same = chips == expected and rmarker == 508 * (fields["preamble_len"] + 8)
        if not same:
            print(f"  frame {n} differs: {fields}")
        frame_ok &= same
    check(frame_ok, "frame chips equal the independent build")

    return TALLY.summary()


if __name__ == "__main__":
    sys.exit(main())
