# =============================================================================
# hexio.py : beat files written by the testbench
# =============================================================================

import numpy as np


def bits_from_hex(words, width):
    """Hex strings (most significant digit first) to an (n, width) bit array."""
    digits = width // 4
    text = "".join(word.rjust(digits, "0") for word in words)
    if len(text) != digits * len(words):
        raise ValueError("hex word wider than %d bits" % width)
    raw = np.frombuffer(bytes.fromhex(text), dtype=np.uint8).reshape(len(words), width // 8)
    return np.unpackbits(raw[:, ::-1], axis=1, bitorder="little")


def hex_from_bits(bits):
    bits = np.atleast_2d(np.asarray(bits, dtype=np.uint8))
    packed = np.packbits(bits, axis=1, bitorder="little")[:, ::-1]
    return [row.tobytes().hex() for row in packed]


def _records(path, fields):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].split()
            if not text:
                continue
            if len(text) != fields:
                raise ValueError("%s:%d: expected %d fields" % (path, number, fields))
            if any(c in "xXzZ" for c in "".join(text)):
                raise ValueError("%s:%d: unknown bits" % (path, number))
            rows.append(text)
    return rows


def read_line_file(path):
    """Records `segment cycle data pilot` to (segment, cycle, data, pilot) arrays."""
    rows = _records(path, 4)
    segment = np.array([int(r[0]) for r in rows], dtype=np.int64)
    cycle = np.array([int(r[1]) for r in rows], dtype=np.int64)
    data = bits_from_hex([r[2] for r in rows], 1024) if rows else np.zeros((0, 1024), np.uint8)
    pilot = bits_from_hex([r[3] for r in rows], 128) if rows else np.zeros((0, 128), np.uint8)
    return segment, cycle, data, pilot


def read_host_file(path):
    """Records `segment cycle data` of accepted host beats."""
    rows = _records(path, 3)
    segment = np.array([int(r[0]) for r in rows], dtype=np.int64)
    cycle = np.array([int(r[1]) for r in rows], dtype=np.int64)
    data = bits_from_hex([r[2] for r in rows], 1024) if rows else np.zeros((0, 1024), np.uint8)
    return segment, cycle, data
