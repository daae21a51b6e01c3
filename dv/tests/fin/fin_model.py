"""Expected output of the finisher, built from the specification's numerics and output layout."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "fp"))
sys.path.insert(0, str(HERE.parent / "red"))

import fp_model  # noqa: E402
from nh_structs import LANES, OUT_BF16, OUT_FP16, OUT_FP32, POOL_MEAN  # noqa: E402

ELEMENT_BYTES = {OUT_FP32: 4, OUT_BF16: 2, OUT_FP16: 2}
QUIET_NAN = {OUT_FP32: fp_model.FP32_QNAN, OUT_BF16: fp_model.BF16_QNAN, OUT_FP16: fp_model.FP16_QNAN}


def element(value, pool, count, has_data, out_fmt):
    if pool == POOL_MEAN and has_data and count:
        value = fp_model.mean(value, count)
    if out_fmt == OUT_BF16:
        return fp_model.fp32_to_bf16(value)
    if out_fmt == OUT_FP16:
        return fp_model.fp32_to_fp16(value)
    return fp_model.canonical32(value)


def output_row(values, pool, count, has_data, poison, out_fmt):
    """The output beats of one bag: bytes of the row, 64 to a beat, little-endian with no gap."""
    size = ELEMENT_BYTES[out_fmt]
    row = bytearray()
    for value in values:
        word = QUIET_NAN[out_fmt] if poison else element(value, pool, count, has_data, out_fmt)
        row += word.to_bytes(size, "little")
    beats = []
    for number in range((len(row) + 63) // 64):
        piece = row[number * 64:(number + 1) * 64]
        beats.append(dict(
            data=int.from_bytes(piece, "little"), keep=(1 << len(piece)) - 1, beat=number,
            last=int(number == (len(row) + 63) // 64 - 1), poison=int(poison),
        ))
    return beats


def training_row(values, momentum, poison):
    """The output beats of one training row: w' as FP32 and then m' as word D, 4D + 4 bytes."""
    words = [fp_model.FP32_QNAN] * (len(values) + 1) if poison else [fp_model.canonical32(v) for v in values] + [momentum]
    row = b"".join(word.to_bytes(4, "little") for word in words)
    beats = []
    count = (len(row) + 63) // 64
    for number in range(count):
        piece = row[number * 64:(number + 1) * 64]
        beats.append(dict(data=int.from_bytes(piece, "little"), keep=(1 << len(piece)) - 1, beat=number,
                          last=int(number == count - 1), poison=int(poison)))
    return beats


def chunk_lanes(values):
    return [values[i:i + LANES] for i in range(0, len(values), LANES)]
