"""FDMT reference against track sums, and the generated tables."""

import os
import re
import shutil
import subprocess
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "rtl", "gen"))

import fdmt_ref as ref  # noqa: E402
import mfrb_fdmt_gen as gen  # noqa: E402

CONFIGS = ("small", "full")
DOC = os.path.join(ROOT, "doc", "fdmt.rst")
TILE = 32


def package_path(config):
    return os.path.join(ROOT, "rtl", "cfg", config, "mfrb_fdmt_tab_pkg.sv")


def read_package(config):
    """Every localparam of a table package, as ints or NumPy arrays."""
    with open(package_path(config), encoding="ascii") as handle:
        text = handle.read()
    values = {}
    pattern = r"localparam int unsigned (\w+)((?:\[\d+\])*) = (.*?);"
    for name, dims, body in re.findall(pattern, text, re.S):
        numbers = [int(v) for v in re.findall(r"\d+", body)]
        if dims:
            shape = [int(v) for v in re.findall(r"\d+", dims)]
            values[name] = np.array(numbers, dtype=np.int64).reshape(shape)
        else:
            values[name] = numbers[0]
    return values


_GEOMETRY = {}


def geometry(config):
    if config not in _GEOMETRY:
        _GEOMETRY[config] = ref.Geometry(config)
    return _GEOMETRY[config]


def noise(shape, seed):
    rng = np.random.default_rng(seed)
    return np.clip(np.rint(rng.normal(0.0, ref.NORM_SIGMA, shape)),
                   -128, 127).astype(np.int64)


# Tables


@pytest.mark.parametrize("config", CONFIGS)
def test_package_is_up_to_date(config):
    print(f"regenerating the {config} package")
    expected = gen.package(gen.Tables(config))
    with open(package_path(config), encoding="ascii") as handle:
        assert handle.read() == expected, "rerun rtl/gen/mfrb_fdmt_gen.py"


@pytest.mark.parametrize("config", CONFIGS)
def test_package_lints(config, tmp_path):
    for tool in ("verilator", "slang"):
        assert shutil.which(tool), f"{tool} is not on PATH"
    print(f"linting the {config} package")
    subprocess.run(["verilator", "--lint-only", "-Wall", package_path(config)],
                   check=True, cwd=tmp_path)
    subprocess.run(["slang", "-Wno-missing-top", package_path(config)],
                   check=True, cwd=tmp_path)


@pytest.mark.parametrize("config", CONFIGS)
def test_rows_and_split_match_reference(config):
    geo = geometry(config)
    tab = read_package(config)
    print(f"checking {tab['NUM_SUB_BANDS']} sub-band entries of {config}")
    for pas in range(3):
        for i in range(geo.iterations + 1):
            base = tab["SUB_BASE"][pas][i]
            row_base = 0
            for s in range(geo.channels >> i):
                a, b = geo.rows[pas][i, s]
                k = base + s
                assert tab["SUB_ROW_FIRST"][k] == a
                assert tab["SUB_ROW_COUNT"][k] == b - a + 1
                assert tab["SUB_ROW_BASE"][k] == row_base
                row_base += b - a + 1
                if i:
                    ratio = geo.ratio[i, s]
                    assert tab["SUB_SPLIT_RATIO"][k] == ratio
                    start = a * ratio + 2**(ref.FRAC_BITS - 1)
                    assert tab["SUB_SPLIT_START"][k] == start
            assert tab["ROW_TOTAL"][pas][i] == row_base


@pytest.mark.parametrize("config", CONFIGS)
def test_formats_and_bounds_match_reference(config):
    geo = geometry(config)
    tab = read_package(config)
    for pas in range(3):
        fmt = geo.formats[pas]
        print(f"pass {pas}: bounds {fmt['linear']} and {fmt['worst']}")
        assert list(tab["WORD_SCALE"][pas]) == fmt["scale"]
        assert list(tab["WORD_SHIFT"][pas]) == fmt["shift"]
        assert list(tab["CODE_SCALE"][pas]) == fmt["code"]
        assert tab["BOUND_LINEAR"][pas] == fmt["linear"]
        assert tab["BOUND_FULL"][pas] == fmt["worst"]
        assert tab["ONCHIP_LAST"][pas] == ref.ONCHIP_LAST[pas]


def high_rows(geo, tab, pas, i):
    """Reference lag windows and the table index of each high row."""
    for s in range(geo.channels >> i):
        lmin, lmax = geo.lags(pas, i, s)
        sub = tab["SUB_BASE"][pas][i] + s
        index = tab["HIGH_BASE"][pas][i] + tab["SUB_HIGH_BASE"][sub]
        for r in range(len(lmin)):
            yield index + r, lmin[r], lmax[r], s, r


@pytest.mark.parametrize("config", CONFIGS)
def test_history_layout(config):
    geo = geometry(config)
    tab = read_package(config)
    offset = 0
    for pas in range(3):
        for i in range(1, ref.ONCHIP_LAST[pas] + 1):
            terms = {}
            for k, lmin, lmax, s, r in high_rows(geo, tab, pas, i):
                if s not in terms:
                    terms[s] = geo.terms(pas, i - 1, 2 * s + 1)
                width = int(tab["HIST_WIDTH"][k])
                assert tab["HIST_LAG_MIN"][k] == lmin
                assert tab["HIST_LAG_MAX"][k] == lmax
                assert lmax <= TILE
                assert 2**(width - 1) >= 128 * terms[s][r]
                assert 2**(width - 2) < 128 * terms[s][r]
                words = -(-lmax * width // tab["HIST_WORD_W"])
                assert tab["HIST_ROW_WORDS"][k] == words
                assert tab["HIST_OFFSET"][k] == offset
                offset += words
    print(f"{config}: {offset} history words per beam")
    assert offset == tab["HIST_BEAM_WORDS"]
    words = list(tab["HIST_ROW_WORDS"])
    assert tab["HIST_PAIR_WORDS"] == max(a + b for a, b in zip(words, words[1:]))


@pytest.mark.parametrize("config", CONFIGS)
def test_ring_slots_cover_every_lag(config):
    geo = geometry(config)
    tab = read_package(config)
    end = 0
    for pas in range(3):
        read_total = 0
        for i in range(ref.ONCHIP_LAST[pas] + 1, geo.iterations + 1):
            base = tab["RING_BASE"][pas][i]
            depth = tab["RING_DEPTH"][pas][i]
            rows = tab["HIGH_TOTAL"][pas][i]
            assert base >= end and base % 4096 == 0
            assert tab["RING_SLOT_BYTES"][pas][i] == (rows + rows % 2) * TILE
            end = base + depth * tab["RING_SLOT_BYTES"][pas][i]
            needed = {}
            for k, lmin, lmax, _, _ in high_rows(geo, tab, pas, i):
                r = k - tab["HIGH_BASE"][pas][i]
                assert tab["RING_LAG_MIN"][k] == lmin
                assert tab["RING_LAG_MAX"][k] == lmax
                assert tab["RING_OFFSET"][k] == base + r * TILE
                first, last = tab["RING_SLOT_FIRST"][k], tab["RING_SLOT_LAST"][k]
                tiles = set()
                for lag in range(lmin, lmax + 1):
                    for u in range(TILE):
                        if u - lag < 0:
                            tiles.add(-((u - lag) // TILE))
                assert tiles == set(range(first, last + 1))
                assert last + 2 <= depth
                needed.setdefault(r // 2, set()).update(tiles)
            beats = sum(len(v) for v in needed.values())
            assert tab["RING_READ_BEATS_ITER"][pas][i] == beats
            assert tab["RING_WRITE_BEATS_ITER"][pas][i] == (rows + 1) // 2
            read_total += beats
        assert tab["RING_READ_BEATS"][pas] == read_total
    print(f"{config}: ring region ends at {end} bytes per beam")
    assert end <= tab["RING_BEAM_BYTES"]


# Reference FDMT against track sums


def sample_rows(geo, pas, count, seed):
    first = 0 if pas == 0 else geo.delays // 2
    rng = np.random.default_rng(seed)
    rows = set(rng.choice(np.arange(first, geo.delays), count, replace=False))
    return sorted(rows | {first, first + 1, geo.delays - 1})


def check_pass(geo, x, pas, rows, tab):
    first = 0 if pas == 0 else geo.delays // 2
    out = ref.fdmt(geo, x, pas)
    exact = ref.fdmt(geo, x, pas, rounding=False)["rows"]
    assert np.array_equal(exact, out["exact"])
    for d in rows:
        assert np.array_equal(exact[d - first], ref.track_sum(geo, x, d)), d
    err = np.abs(out["rows"] - exact)
    print(f"pass {pas}: {len(rows)} rows match their track sums, "
          f"rounding error at most {err.max()}, code bound {out['bound'].max()}, "
          f"exact-sum bound {out['bound_exact'].max()}, "
          f"linear codes {out['linear']}")
    assert (err <= out["bound"]).all()
    assert (out["bound"] <= out["bound_exact"]).all()
    assert out["bound_exact"].max() <= tab["BOUND_FULL"][pas]
    if out["linear"]:
        assert out["bound"].max() <= tab["BOUND_LINEAR"][pas]
    return out["linear"]


@pytest.mark.parametrize("pas", range(3))
def test_small_noise_every_row(pas):
    geo = geometry("small")
    tab = read_package("small")
    x = noise((geo.channels, 768), 100 + pas)
    first = 0 if pas == 0 else geo.delays // 2
    assert check_pass(geo, x, pas, range(first, geo.delays), tab)


def test_small_full_scale_and_bright_pulse():
    geo = geometry("small")
    tab = read_package("small")
    rng = np.random.default_rng(7)
    x = rng.integers(-128, 128, (geo.channels, 512))
    x[:, 300] = 127
    for c, offset, m in ref.track(geo, 90):
        x[c, 400 - offset - m:400 - offset + 1] = 127
    for pas in range(3):
        first = 0 if pas == 0 else geo.delays // 2
        check_pass(geo, x, pas, range(first, geo.delays), tab)


def test_full_noise_sampled_rows():
    geo = geometry("full")
    tab = read_package("full")
    x = noise((geo.channels, 2304), 200)
    assert check_pass(geo, x, 0, sample_rows(geo, 0, 40, 201), tab)


def test_full_bright_pulse():
    geo = geometry("full")
    tab = read_package("full")
    x = noise((geo.channels, 2304), 300)
    for c, offset, m in ref.track(geo, 1500):
        x[c, 2200 - offset - m:2200 - offset + 1] += 15
    rows = sorted(set(sample_rows(geo, 0, 12, 301)) | {1498, 1500, 1502})
    check_pass(geo, np.clip(x, -128, 127), 0, rows, tab)


# Codes


def test_code_steps():
    values = np.arange(-140000, 140001)
    for g in (0, 2, 3, 6):
        byte, err = ref.encode(values, g)
        back = ref.decode(byte, g)
        assert (np.abs(back - values) <= err).all()
        assert (np.diff(back) >= 0).all()
        inside = np.abs(values) < 2016 * 2**g
        assert (np.abs(back[~inside]) == 1984 * 2**g).all()
        assert (err[inside] <= np.maximum(2**g // 2, np.abs(values[inside]) / 31.5)).all()
        levels = np.unique(np.abs(back))
        steps = np.diff(levels) / levels[1:]
        assert steps[levels[1:] > 16 * 2**g].max() <= 2 / 34
    print("code round trip, step and saturation checked")
    assert ref.decode(0x7F, 0) == 1984
    assert ref.decode(0xFF, 2) == -1984 * 4


def test_code_ties():
    for g in range(8):
        for e in range(1, 8):
            k = g + e - 1
            if k == 0:
                continue
            # Words exactly halfway between two levels of this exponent
            first = 0 if e == 1 else 16
            levels = np.arange(first, 31)
            words = (2 * levels + 1) << (k - 1)
            words = words[words < (2016 << g)]
            for sign in (1, -1):
                byte, _ = ref.encode(sign * words, g)
                back = np.abs(ref.decode(byte, g)) >> k
                assert (back % 2 == 0).all()
                assert (np.abs(back - (words >> k)) <= 1).all()
    print("ties of every code scale and exponent take the even level")


def test_code_unbiased():
    for g in (1, 2, 3):
        for e in (1, 3):
            # Cover whole periods of the level step at exponent e
            step = 2**(g + e)
            low = (16 << (g + e - 1)) if e > 1 else 0
            values = np.arange(low, low + 4 * step)
            values = values[np.abs(values) < 2016 * 2**g]
            values = np.concatenate([values, -values])
            byte, _ = ref.encode(values, g)
            error = ref.decode(byte, g) - values
            print(f"code scale {g}, exponent {e}: mean error {error.mean():.4f}, "
                  f"mean error away from zero {(error * np.sign(values)).mean():.4f}")
            assert error.sum() == 0
            assert (error * np.sign(values)).sum() == 0


# Documentation figures


def doc_text():
    """The document with each line's indentation removed."""
    with open(DOC, encoding="utf-8") as handle:
        return "\n".join(line.strip() for line in handle.read().splitlines())


@pytest.mark.parametrize("config", CONFIGS)
def test_doc_tables_match_generator(config):
    doc = doc_text()
    _, tables = gen.figure_tables(config)
    for key, text in tables.items():
        print(f"looking for the {config} {key} table")
        assert text in doc, f"{config} {key} table differs from the generator"


def test_doc_totals_match_generator():
    assert gen.totals_table() in doc_text()
