#!/usr/bin/env python3
"""Decimation filter coefficients for the channel front end.

Designs the symmetric decimate-by-4 FIR, checks it against the rejection
and flatness limits of the specification, and writes the constant table
used by the RTL and the C++ model. With --study it first runs the
double-precision cutoff study that chose the band edges.
"""

import argparse
import math
import pathlib
import sys

import numpy as np

SAMPLE_RATE = 32e6
TAPS = 76
PAIRS = TAPS // 2
COEF_WIDTH = 16
COEF_FRAC = 17

PASS_EDGE = 1.0e6
STOP_EDGE = 3.0e6

REJECTION_LIMIT_DB = 60.0
FLATNESS_LIMIT_DB = 0.1
FLAT_BAND = 1.0e6
IMAGE_CENTRES = (8e6, 16e6)
IMAGE_HALF_WIDTH = 1.5e6

ROOT = pathlib.Path(__file__).resolve().parents[3]
RTL_OUT = ROOT / "rtl/frontend/qf_fe_fir_coef.sv"
MODEL_OUT = ROOT / "dv/model/frontend_fir_coef.h"


def design(pass_edge, stop_edge, iterations=30):
    """Weighted least squares, reweighted towards equiripple."""
    freq = np.linspace(0.0, SAMPLE_RATE / 2, 4000)
    passband = freq <= pass_edge
    stopband = freq >= stop_edge
    used = passband | stopband
    grid = freq[used]
    target = np.where(passband[used], 1.0, 0.0)
    weight = np.ones(grid.size)
    basis = 2.0 * np.cos(2 * np.pi * np.outer(grid / SAMPLE_RATE, np.arange(PAIRS) - (TAPS - 1) / 2))
    for _ in range(iterations):
        root = np.sqrt(weight)
        half, *_ = np.linalg.lstsq(basis * root[:, None], target * root, rcond=None)
        error = np.abs(basis @ half - target)
        weight = weight * (1.0 + error / error.max())
    taps = np.concatenate([half, half[::-1]])
    return taps / taps.sum()


def quantize(taps):
    """Round to COEF_WIDTH bits with a DC gain of exactly 2^COEF_FRAC."""
    scale = 1 << COEF_FRAC
    half = np.round(taps[:PAIRS] * scale).astype(np.int64)
    residual = scale - 2 * int(half.sum())
    half[np.argmax(half)] += residual // 2
    quantized = np.concatenate([half, half[::-1]])
    assert quantized.sum() == scale
    assert np.abs(quantized).max() < (1 << (COEF_WIDTH - 1))
    return quantized


def response_db(taps, freq):
    phase = np.exp(-2j * np.pi * np.outer(freq / SAMPLE_RATE, np.arange(taps.size)))
    gain = np.abs(phase @ taps) / abs(taps.sum())
    return 20 * np.log10(np.maximum(gain, 1e-12))


def check(quantized):
    freq = np.linspace(0.0, SAMPLE_RATE / 2, 32001)
    level = response_db(quantized.astype(float), freq)
    image = np.zeros(freq.size, bool)
    for centre in IMAGE_CENTRES:
        image |= np.abs(freq - centre) <= IMAGE_HALF_WIDTH
    rejection = -level[image].max()
    flat = level[freq <= FLAT_BAND]
    flatness = flat.max() - flat.min()
    print(f"image rejection {rejection:.1f} dB (limit {REJECTION_LIMIT_DB:.0f} dB)")
    print(f"passband ripple to 1 MHz {flatness:.4f} dB (limit {FLATNESS_LIMIT_DB} dB)")
    print(f"sum of |h| {np.abs(quantized).sum() / (1 << COEF_FRAC):.4f}")
    return rejection >= REJECTION_LIMIT_DB and flatness <= FLATNESS_LIMIT_DB


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2))


def q_inverse(p):
    low, high = 0.0, 12.0
    for _ in range(80):
        middle = (low + high) / 2
        if q_function(middle) > p:
            low = middle
        else:
            high = middle
    return low


def study(seed=1, bits=4000):
    """Compare band edges by I&D loss, carrier phase noise and false crossings."""
    rng = np.random.default_rng(seed)
    samples_per_bit = 64
    data = rng.integers(0, 2, bits)
    symbol = np.cumprod(np.where(data == 1, -1.0, 1.0))
    amplitude = 1.0
    baseband = np.repeat(symbol * amplitude / 2, samples_per_bit).astype(complex)

    # Real ADC noise of one-sided density N0 over 16 MHz leaves N0 * 8 MHz on each rail.
    def rail_variance(ebn0_db):
        ebn0 = 10 ** (ebn0_db / 10)
        bit_time = samples_per_bit / SAMPLE_RATE
        return amplitude**2 * bit_time / (2 * ebn0) * SAMPLE_RATE / 4

    print("pass MHz  stop MHz  I&D loss at 5 dB  carrier phase rms  false crossings per bit")
    for pass_edge, stop_edge in ((1.0e6, 2.5e6), (1.0e6, 3.0e6), (1.25e6, 3.5e6),
                                 (1.5e6, 4.0e6), (1.5e6, 5.0e6), (2.0e6, 6.0e6)):
        taps = design(pass_edge, stop_edge)

        # Find the best integrate-and-dump phase on the noise-free signal
        clean = np.convolve(baseband, taps)[:baseband.size]
        best = None
        for offset in range(64):
            decimated = clean[offset::4]
            count = decimated.size // 16 - 4
            dump = decimated[32:32 + 16 * count].real.reshape(count, 16).sum(axis=1)
            score = np.mean(np.abs(dump))
            if best is None or score > best[0]:
                best = (score, offset, dump)
        _, offset, dump = best

        # Turn the ISI spread into an Eb/N0 loss at 5 dB
        window = np.zeros(60 + taps.size)
        for i in range(16):
            window[4 * i:4 * i + taps.size] += taps
        spread = math.sqrt(rail_variance(5.0) * np.sum(window**2))
        error_rate = np.mean([q_function(abs(v) / spread) for v in dump])
        ideal = 10 ** 0.5
        loss = 10 * math.log10(ideal / (q_inverse(error_rate) ** 2 / 2))

        # Measure carrier phase noise and false crossings at 10 dB
        deviation = math.sqrt(rail_variance(10.0))
        noise = rng.normal(0, deviation, baseband.size) + 1j * rng.normal(0, deviation, baseband.size)
        noisy = np.convolve(baseband + noise, taps)[:baseband.size][offset::4]
        block = 256
        usable = noisy.size // block * block
        squared = (noisy[:usable] ** 2).reshape(-1, block).mean(axis=1)
        phase_rms = np.degrees(np.std(np.angle(squared))) / 2
        sign = np.sign(noisy.real)
        crossings = np.nonzero(np.diff(sign) != 0)[0]
        near = np.zeros(sign.size, bool)
        for start in np.nonzero(data == 1)[0] * 16 + ((TAPS - 1) / 2 - offset) / 4:
            near[max(int(start) - 2, 0):max(int(start) + 3, 0)] = True
        false_rate = np.sum(~near[crossings]) / bits
        print(f"{pass_edge / 1e6:8.2f}  {stop_edge / 1e6:8.2f}  {loss:13.3f} dB  "
              f"{phase_rms:12.2f} deg  {false_rate:14.3f}")


def write_rtl(quantized):
    lines = [
        "// Decimation filter coefficient table",
        "// Generated by rtl/frontend/gen/fir_coef.py, do not edit.",
        "",
        "module qf_fe_fir_coef #(",
        "    parameter int unsigned IndexWidth = 6,",
        "    parameter int unsigned CoefWidth  = 16",
        ") (",
        "    input  logic        [IndexWidth-1:0] index_i,",
        "    output logic signed [ CoefWidth-1:0] coef_o",
        ");",
        "",
        f"  // Half of the {TAPS} symmetric taps, in units of 2^-{COEF_FRAC}",
        f"  localparam int unsigned TableTaps = {TAPS};",
        "",
        "  always_comb begin",
        "    unique case (index_i)",
    ]
    for index in range(PAIRS):
        value = int(quantized[index])
        sign = "-" if value < 0 else ""
        lines.append(f"      {index}: coef_o = {sign}{COEF_WIDTH}'sd{abs(value)};")
    lines += [
        "      default: coef_o = '0;",
        "    endcase",
        "  end",
        "",
        "  // Table must match the package",
        f"  if (TableTaps != qf_pkg::FirTaps || CoefWidth != {COEF_WIDTH}) begin : g_table_mismatch",
        "    $error(\"coefficient table was generated for another filter length\");",
        "  end",
        "",
        "endmodule",
        "",
    ]
    text = "\n".join(lines)
    RTL_OUT.write_text(text)


def write_model(quantized):
    values = ", ".join(str(int(v)) for v in quantized[:PAIRS])
    text = (
        "// Decimation filter coefficients for the front-end model\n"
        "// Generated by rtl/frontend/gen/fir_coef.py, do not edit.\n"
        "\n"
        "#pragma once\n"
        "\n"
        "#include <cstdint>\n"
        "\n"
        "namespace qf {\n"
        "\n"
        f"constexpr int kFirTaps = {TAPS};\n"
        f"constexpr int kFirCoefFrac = {COEF_FRAC};\n"
        f"constexpr int32_t kFirHalf[{PAIRS}] = {{{values}}};\n"
        "\n"
        "}  // namespace qf\n"
    )
    MODEL_OUT.write_text(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--study", action="store_true", help="run the cutoff study first")
    parser.add_argument("--check-only", action="store_true", help="check without writing files")
    args = parser.parse_args()
    if args.study:
        print("cutoff study")
        study()
    print(f"designing {TAPS} taps, pass edge {PASS_EDGE / 1e6} MHz, stop edge {STOP_EDGE / 1e6} MHz")
    quantized = quantize(design(PASS_EDGE, STOP_EDGE))
    if not check(quantized):
        print("FAIL: filter misses the specification")
        return 1
    if not args.check_only:
        write_rtl(quantized)
        write_model(quantized)
        print(f"wrote {RTL_OUT.relative_to(ROOT)} and {MODEL_OUT.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
