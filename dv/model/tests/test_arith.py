import itertools
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from abx_model import fp, mean_factor, weight_fixed
from abx_model.check import bf16_reference, bf16_to_fp32_reference

rng = np.random.default_rng(7)


def test_float_environment():
    fp.check_float_environment()


def random_bits(n):
    b = rng.integers(0, 1 << 32, n, dtype=np.uint64).astype(np.uint32)
    special = np.array([0, 0x80000000, 1, 0x80000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF,
                        0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC00005, 0x3F800000,
                        0x3F808000, 0x3F818000, 0x3F80FFFF, 0x7F7F8000, 0x7F7F7FFF], np.uint32)
    return np.concatenate([special, b])


def test_round_dyadic_matches_float64_to_float32():
    x = rng.standard_normal(4000) * np.exp2(rng.integers(-160, 130, 4000))
    x = np.concatenate([x, [2.0**-150, 3 * 2.0**-151, 2.0**-149 * 1.5, 2.0**128 * 0.99999999]])
    with np.errstate(over="ignore"):
        expect = x.astype(np.float32).view(np.uint32)
    for value, want in zip(x, expect):
        f = Fraction(float(value))
        sign = int(f < 0)
        f = abs(f)
        den_log = f.denominator.bit_length() - 1
        got = fp.round_dyadic(sign, f.numerator, -den_log, fp.FP32)
        assert got == int(want), (value, hex(got), hex(int(want)))


def test_round_dyadic_bf16_matches_ml_dtypes():
    x = fp.from_bits32(random_bits(4000))
    x = x[~np.isnan(x)]
    expect = x.astype(ml_dtypes.bfloat16).view(np.uint16)
    for value, want in zip(x, expect):
        d = fp.decode32(int(fp.bits32(value)))
        if d[0] == "inf":
            continue
        assert fp.round_dyadic(d[0], d[1], d[2], fp.BF16) == int(want)


def test_bf16_conversions_match_ml_dtypes():
    x = fp.from_bits32(random_bits(20000))
    assert np.array_equal(fp.fp32_to_bf16(x), bf16_reference(x))
    h = np.arange(1 << 16, dtype=np.uint32)
    assert np.array_equal(fp.bits32(fp.bf16_to_fp32(h)), fp.bits32(bf16_to_fp32_reference(h)))
    assert fp.fp32_to_bf16(fp.from_bits32(np.uint32(0x7F800001))) == 0x7FC0
    assert fp.bits32(fp.bf16_to_fp32(np.uint32(0xFFC0))) == fp.CANON_NAN32


def test_add_is_canonical():
    a = fp.from_bits32(np.array([0x7F800000, 0xFFC00005, 0x80000000, 0x80000000], np.uint32))
    b = fp.from_bits32(np.array([0xFF800000, 0x3F800000, 0x80000000, 0x00000000], np.uint32))
    assert list(fp.bits32(fp.add(a, b))) == [0x7FC00000, 0x7FC00000, 0x80000000, 0x00000000]


def test_maxmin_rules_and_order_freedom():
    vals = fp.from_bits32(np.array([0x00000000, 0x80000000, 0x3F800000, 0xBF800000,
                                    0x7F800000, 0xFF800000, 0x00000001, 0x80000001], np.uint32))
    for a, b in itertools.product(vals, vals):
        assert fp.bits32(fp.fmax(a, b)) == fp.bits32(fp.fmax(b, a))
        assert fp.bits32(fp.fmin(a, b)) == fp.bits32(fp.fmin(b, a))
    assert fp.bits32(fp.fmax(np.float32(0.0), np.float32(-0.0))) == 0
    assert fp.bits32(fp.fmin(np.float32(0.0), np.float32(-0.0))) == 0x80000000
    nan = fp.from_bits32(np.uint32(0xFFC00005))
    assert fp.bits32(fp.fmax(nan, np.float32(1))) == fp.CANON_NAN32
    assert fp.bits32(fp.fmin(np.float32(1), nan)) == fp.CANON_NAN32


def test_numpy_maximum_behaviour_as_documented():
    # the verification plan records these observations; a change in NumPy shows up here
    pz, nz = np.float32(0.0), np.float32(-0.0)
    assert fp.bits32(np.maximum(pz, nz)) == 0x80000000
    assert fp.bits32(np.maximum(nz, pz)) == 0x00000000
    n1 = fp.from_bits32(np.uint32(0x7FC00001))
    n2 = fp.from_bits32(np.uint32(0x7FC00002))
    assert fp.bits32(np.maximum(n1, n2)) == 0x7FC00001
    odd = fp.from_bits32(np.uint32(0xFFC00005))
    assert fp.bits32(np.maximum(np.float32(1.0), odd)) == 0xFFC00005
    assert fp.bits32(np.maximum.reduce(np.array([1.0, odd, 2.0], np.float32))) == 0xFFC00005
    long = np.ones(100, np.float32)
    long[50] = odd
    assert fp.bits32(np.maximum.reduce(long)) == fp.CANON_NAN32


def test_mean_factor_is_exact():
    for d in list(range(1, 300)) + [1023, 1024, 1025, 2047, 2048, 65535, 100000, 2**31 - 1]:
        m, shift = mean_factor(d)
        assert 2**30 <= m <= 2**31
        assert m == (2**shift) // d
        assert Fraction(m, 2**shift) <= Fraction(1, d) < Fraction(m + 1, 2**shift)


@pytest.mark.parametrize("wfrac", [0, 3, 8, 15])
def test_weight_fixed_point(wfrac):
    w = np.concatenate([rng.standard_normal(2000).astype(np.float32) * 4,
                        np.float32([0.5, -0.5, 1.5, 2.5, 1e6, -1e6, 2.0**-20])])
    scaled = w.astype(np.float64) * 2.0**wfrac
    expect = np.clip(np.round(scaled), -32768, 32767).astype(np.int64)
    got = [weight_fixed(int(b), wfrac) for b in fp.bits32(w)]
    assert list(expect) == got
