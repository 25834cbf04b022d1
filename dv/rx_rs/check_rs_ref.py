#!/usr/bin/env python3
"""Cross-check the RS bench's reference encoder and decoder with galois and reedsolo."""

import sys

import galois
import numpy as np
import reedsolo

PARITY = 8


def parse_symbols(text):
    return [int(token) for token in text.split()]


def main():
    if len(sys.argv) != 2:
        print("usage: check_rs_ref.py VECTORS")
        print("0 passed, 1 failed")
        return 1

    field = galois.GF(2**6, irreducible_poly="x^6+x+1")
    code = galois.ReedSolomon(63, 63 - PARITY, field=field, c=1)
    codec = reedsolo.RSCodec(nsym=PARITY, nsize=63, c_exp=6, prim=0x43, fcr=1, generator=2)

    passed = 0
    failed = 0
    counts = {"encode": 0, "decoded": 0, "flagged": 0}

    def check(ok, message):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            if failed <= 20:
                print("FAIL " + message)

    # Read the vectors, grouping the decoder cases by block length
    print("check_rs_ref: reading " + sys.argv[1])
    encodings = []
    by_length = {}
    with open(sys.argv[1]) as handle:
        for line_number, line in enumerate(handle, 1):
            kind, rest = line.split(" ", 1)
            if kind == "E":
                head, word_text = rest.split("|")
                fields = parse_symbols(head)
                encodings.append((line_number, fields[0], fields[1:], parse_symbols(word_text)))
            else:
                head, outcome_text, data_text = rest.split("|")
                fields = parse_symbols(head)
                fail, corrections = parse_symbols(outcome_text)
                case = (line_number, fields[1:], fail, corrections, parse_symbols(data_text))
                by_length.setdefault(fields[0], []).append(case)

    # Encoder against both libraries
    print(f"check_rs_ref: {len(encodings)} encodings")
    for line_number, k, data, word in encodings:
        by_galois = [int(v) for v in code.encode(field(data))]
        by_reedsolo = list(codec.encode(bytes(data)))
        check(by_galois == word, f"line {line_number}: galois encodes k={k} to {by_galois}, reference {word}")
        check(by_reedsolo == word, f"line {line_number}: reedsolo encodes k={k} to {by_reedsolo}")
        counts["encode"] += 1

    # Decoder against both libraries, galois one batch per block length
    print(f"check_rs_ref: decoding {sum(map(len, by_length.values()))} blocks")
    for k, cases in sorted(by_length.items()):
        words = field(np.array([case[1] for case in cases]))
        messages, found = code.decode(words, errors=True)
        for index, (line_number, word, fail, corrections, data) in enumerate(cases):
            counts["flagged" if fail else "decoded"] += 1

            # galois: number of corrected symbols, -1 when it cannot decode
            galois_fail = int(found[index]) < 0
            check(galois_fail == bool(fail), f"line {line_number}: k={k} galois fail {galois_fail}, reference {fail}")
            if not galois_fail and not fail:
                message = [int(v) for v in messages[index]]
                check(message == data and int(found[index]) == corrections,
                      f"line {line_number}: k={k} galois gives {message} with {int(found[index])}")

            # reedsolo: raises when it cannot decode
            try:
                message, _, errata = codec.decode(bytes(word))
                reedsolo_fail = False
            except reedsolo.ReedSolomonError:
                reedsolo_fail = True
            check(reedsolo_fail == bool(fail),
                  f"line {line_number}: k={k} reedsolo fail {reedsolo_fail}, reference {fail}")
            if not reedsolo_fail and not fail:
                check(list(message) == data and len(errata) == corrections,
                      f"line {line_number}: k={k} reedsolo gives {list(message)} with {len(errata)}")

    print(f"check_rs_ref: {counts['encode']} encodings, {counts['decoded']} decoded and "
          f"{counts['flagged']} flagged blocks")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
