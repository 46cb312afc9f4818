#!/usr/bin/env python3
"""FDMT constant-table generator."""

import argparse
import math
import sys
from decimal import Decimal
from fractions import Fraction

CONFIGS = {
    "small": {"beams": 4, "channels": 64, "delays": 128},
    "full": {"beams": 32, "channels": 1024, "delays": 2048},
}

FREQ_LO_MHZ = 1200.0
FREQ_HI_MHZ = 1600.0
NUM_PASSES = 3
ONCHIP_LAST = (4, 3, 3)
BLOCK = 32
TILE_BYTES = 32
BEAT_BYTES = 64
RING_ALIGN = 4096
SPLIT_FRAC_BITS = 20
INPUT_BITS = 8
WORD_BITS = 16
HIST_WORD_BITS = 16
NORM_SIGMA = 3.75
CODE_SIGMA = 3
CODE_MANT_BITS = 4
CODE_EXP_MAX = 7
PERIOD_US = 64
TIE_MARGIN = 1e-3

GENERATOR = "rtl/gen/mfrb_fdmt_gen.py"

HIST_LINE_WORDS = 16
HIST_COLS = 32
HIST_TILE_LINES = 256
ONCHIP_PORTS = 8
OFFCHIP_BANKS = 4

# RAMs whose size is an RTL parameter rather than a table figure, as the full
# build instantiates them: unit, memory, instances, depth, width
RTL_SRAM = (
    ("fdmt off-chip", "prefetch tiles", 6, 256, 256),
    ("fdmt off-chip", "prefetch pair tables", 2, 256, 25),
    ("fdmt off-chip", "lag-0 queue", 1, 1024, 512),
    ("fdmt off-chip", "write queue", 1, 64, 541),
    ("fdmt off-chip", "output queue", 1, 16, 1053),
    ("fdmt off-chip", "ring walk queue", 1, 4, 99),
    ("fdmt off-chip", "ring request queue", 1, 8, 57),
    ("fdmt off-chip", "ring run queue", 1, 64, 21),
    ("fdmt reader", "read buffer", 1, 256, 512),
    ("ingest", "input FIFO", 2, 2048, 130),
    ("ingest", "resync queue", 1, 16, 128),
    ("rfi", "channel statistics", 2, 4096, 128),
    ("rfi", "spectrum buffer", 1, 512, 140),
    ("norm", "decimator partials", 2, 4096, 64),
    ("injector", "spectrum buffers", 1, 512, 48),
    ("ring writer", "packer FIFOs", 3, 32, 570),
    ("ring writer", "completion queue", 1, 64, 57),
    ("memory manager", "reorder buffer", 1, 1024, 513),
    ("memory manager", "write combining buffers", 5, 64, 576),
    ("trial", "row statistics", 32, 4096, 35),
    ("trial", "row FIFO", 1, 64, 527),
    ("trial", "plane read buffers", 2, 64, 512),
    ("cluster", "cluster table", 1, 512, 247),
    ("candidate queue", "candidate FIFO", 1, 256, 256),
    ("candidate queue", "trigger FIFO", 1, 16, 192),
    ("cut-out", "request queue", 1, 256, 128),
    ("cut-out", "copy buffer", 1, 32, 512),
)


def ceil_div(a, b):
    return -(-a // b)


def signed_bits(terms):
    """Bits of a signed sum of `terms` int8 samples."""
    return INPUT_BITS + (terms - 1).bit_length()


def split_ratio(channels, iteration, sub):
    """Low-half delay fraction in fixed point, and its distance from a tie."""
    df = (FREQ_HI_MHZ - FREQ_LO_MHZ) / channels
    width = 1 << iteration
    f_a = FREQ_LO_MHZ + sub * width * df
    f_m = f_a + (width // 2) * df
    f_b = f_a + width * df
    ratio = (f_a**-2 - f_m**-2) / (f_a**-2 - f_b**-2)
    scaled = ratio * (1 << SPLIT_FRAC_BITS)
    fixed = int(math.floor(scaled + 0.5))
    return fixed, abs(scaled - math.floor(scaled) - 0.5)


def split_low(d, ratio):
    return (d * ratio + (1 << (SPLIT_FRAC_BITS - 1))) >> SPLIT_FRAC_BITS


def code_error(magnitude, scale):
    """Largest code error at a word magnitude, and how much of it rounds up."""
    top = (2 << CODE_MANT_BITS) - 1
    if magnitude >= (2 * top + 1) << (scale + CODE_EXP_MAX - 2):
        return magnitude - (top << (scale + CODE_EXP_MAX - 1)), 0
    for e in range(1, CODE_EXP_MAX + 1):
        shift = scale + e - 1
        q = (magnitude + ((1 << shift) >> 1)) >> shift
        if q <= top:
            exponent = e if q >= 1 << CODE_MANT_BITS else 0
            half = (1 << (scale + max(exponent, 1) - 1)) >> 1
            return half, half
    raise AssertionError("unreachable")


class Tables:
    """Every table and figure of one configuration."""

    def __init__(self, name):
        cfg = CONFIGS[name]
        self.name = name
        self.beams = cfg["beams"]
        self.channels = cfg["channels"]
        self.delays = cfg["delays"]
        self.iterations = self.channels.bit_length() - 1
        self.levels = range(self.iterations + 1)
        self.min_tie_margin = 1.0
        self.ratio = [self._ratios(i) for i in self.levels]
        assert self.min_tie_margin > TIE_MARGIN
        self.passes = [self._build_pass(p) for p in range(NUM_PASSES)]
        self._layout_history()
        self._layout_rings()
        self._flatten()

    def _ratios(self, i):
        row = []
        for s in range(self.channels >> i):
            fixed = 0
            if i > 0:
                fixed, margin = split_ratio(self.channels, i, s)
                self.min_tie_margin = min(self.min_tie_margin, margin)
            row.append(fixed)
        return row

    # Rows, lags and terms of one pass
    def _build_pass(self, pas):
        top = self.iterations
        first = [[0] * (self.channels >> i) for i in self.levels]
        last = [[0] * (self.channels >> i) for i in self.levels]
        first[top][0] = 0 if pas == 0 else self.delays // 2
        last[top][0] = self.delays - 1

        # Propagate needed rows downwards
        for i in range(top, 0, -1):
            for s in range(self.channels >> i):
                ratio = self.ratio[i][s]
                lo_a = split_low(first[i][s], ratio)
                lo_b = split_low(last[i][s], ratio)
                first[i - 1][2 * s] = lo_a
                last[i - 1][2 * s] = lo_b
                first[i - 1][2 * s + 1] = first[i][s] - lo_a
                last[i - 1][2 * s + 1] = last[i][s] - lo_b

        # Count terms upwards and record lag windows
        terms = [[[m + 1 for m in range(first[0][c], last[0][c] + 1)]
                  for c in range(self.channels)]]
        lag_min = [[]]
        lag_max = [[]]
        for i in range(1, top + 1):
            level = []
            mins = []
            maxs = []
            for s in range(self.channels >> i):
                ratio = self.ratio[i][s]
                lo_first = first[i - 1][2 * s]
                hi_first = first[i - 1][2 * s + 1]
                count = last[i - 1][2 * s + 1] - hi_first + 1
                lmin = [None] * count
                lmax = [None] * count
                row = []
                for d in range(first[i][s], last[i][s] + 1):
                    d_lo = split_low(d, ratio)
                    r = d - d_lo - hi_first
                    row.append(terms[i - 1][2 * s][d_lo - lo_first] +
                               terms[i - 1][2 * s + 1][r])
                    if lmin[r] is None:
                        lmin[r] = d_lo
                    lmax[r] = d_lo
                level.append(row)
                mins.extend(lmin)
                maxs.extend(lmax)
            terms.append(level)
            lag_min.append(mins)
            lag_max.append(maxs)

        info = {
            "first": first,
            "last": last,
            "terms": terms,
            "lag_min": lag_min,
            "lag_max": lag_max,
            "onchip_last": ONCHIP_LAST[pas],
            "reported_first": first[top][0],
        }
        info["rows"] = [sum(l - f + 1 for f, l in zip(first[i], last[i]))
                        for i in self.levels]
        info["high_rows"] = [0] + [len(lag_max[i]) for i in range(1, top + 1)]
        info["group_rows"] = [
            [sum(last[i][s] - first[i][s] + 1
                 for s in range(parity, self.channels >> i, 2))
             for parity in (0, 1)]
            for i in self.levels]
        info["adds"] = [sum(last[0])] + info["rows"][1:]
        self._numeric(info)
        return info

    def high_terms(self, info, i):
        """Terms of the high rows read by iteration i, in high-row order."""
        out = []
        for s in range(self.channels >> i):
            out.extend(info["terms"][i - 1][2 * s + 1])
        return out

    # Word scale, shift, code scale and error bounds
    def _numeric(self, info):
        top = self.iterations
        on = info["onchip_last"]
        full_scale = 1 << (INPUT_BITS - 1)
        for key in ("scale", "shift", "code", "width", "bound", "bound_lin",
                    "excess"):
            info[key] = [0] * (top + 1)
        scale = info["scale"]
        code = info["code"]
        excess = info["excess"]
        info["code_sigma"] = [None] * (top + 1)
        for i in self.levels:
            terms_max = max(max(row) for row in info["terms"][i])
            info["width"][i] = signed_bits(terms_max)
            if i <= on:
                assert info["width"][i] < WORD_BITS
                continue
            info["width"][i] = WORD_BITS

            # Code scale from the mean noise of the stored rows
            high = self.high_terms(info, i)
            sigma = NORM_SIGMA * math.sqrt(sum(high) / len(high))
            level = math.log2(sigma / (CODE_SIGMA << scale[i - 1]))
            assert abs(level - math.floor(level) - 0.5) > TIE_MARGIN
            code[i] = max(0, int(math.floor(level + 0.5)))
            unit = 1 << (scale[i - 1] + code[i])
            info["code_sigma"][i] = (NORM_SIGMA * math.sqrt(min(high)) / unit,
                                     NORM_SIGMA * math.sqrt(max(high)) / unit)

            # Largest stored word, its code error and its rounding up
            high_mag = ((full_scale * max(high) + excess[i - 1]) >>
                        scale[i - 1])
            error, up = code_error(high_mag, code[i])
            assert high_mag + up < 1 << WORD_BITS
            half_lin = (1 << code[i]) >> 1

            # Shift once when the largest word would not fit
            for k in (0, 1):
                s = scale[i - 1] + k
                rnd = (1 << s) >> 1 if k else 0
                grow = 2 * excess[i - 1] + (up << scale[i - 1]) + rnd
                if (full_scale * terms_max + grow) >> s < 1 << (WORD_BITS - 1):
                    break
            else:
                raise ValueError("word overflows after one shift")
            scale[i] = s
            info["shift"][i] = k
            excess[i] = grow
            info["bound"][i] = (2 * info["bound"][i - 1] +
                                (error << scale[i - 1]) + rnd)
            info["bound_lin"][i] = (2 * info["bound_lin"][i - 1] +
                                    (half_lin << scale[i - 1]) + rnd)

    # On-chip history packing
    def _layout_history(self):
        offset = 0
        self.hist_rows = []
        for pas, info in enumerate(self.passes):
            info["hist_words"] = [0] * (self.iterations + 1)
            info["hist_bits"] = [0] * (self.iterations + 1)
            for i in range(1, info["onchip_last"] + 1):
                terms = self.high_terms(info, i)
                for r, lmax in enumerate(info["lag_max"][i]):
                    assert lmax <= BLOCK
                    w = signed_bits(terms[r])
                    words = ceil_div(lmax * w, HIST_WORD_BITS)
                    self.hist_rows.append({
                        "lag_min": info["lag_min"][i][r],
                        "lag_max": lmax,
                        "offset": offset,
                        "width": w,
                        "words": words,
                    })
                    info["hist_words"][i] += words
                    info["hist_bits"][i] += lmax * w
                    offset += words
        self.hist_beam_words = offset

    # Rows of one sub-band parity in the largest on-chip iteration
    def onchip_group_rows(self):
        return max(max(info["group_rows"][i])
                   for info in self.passes
                   for i in range(info["onchip_last"] + 1))

    # Off-chip ring layout
    def _layout_rings(self):
        offset = 0
        self.ring_rows = []
        for info in self.passes:
            top = self.iterations + 1
            for key in ("ring_base", "ring_depth", "ring_slot_bytes",
                        "ring_bytes", "read_beats", "write_beats"):
                info[key] = [0] * top
            for i in range(info["onchip_last"] + 1, top):
                lmins = info["lag_min"][i]
                lmaxs = info["lag_max"][i]
                count = len(lmaxs)
                slot_rows = count + (count & 1)
                info["ring_base"][i] = offset
                info["ring_depth"][i] = ceil_div(max(lmaxs), BLOCK) + 2
                info["ring_slot_bytes"][i] = slot_rows * TILE_BYTES
                info["ring_bytes"][i] = (info["ring_depth"][i] *
                                         info["ring_slot_bytes"][i])
                info["write_beats"][i] = slot_rows // 2
                spans = []
                for r in range(count):
                    lmin, lmax = lmins[r], lmaxs[r]
                    if lmax == 0:
                        first, last = 1, 0
                    else:
                        first = max(1, ceil_div(lmin - (BLOCK - 1), BLOCK))
                        last = ceil_div(lmax, BLOCK)
                    spans.append(set(range(first, last + 1)))
                    self.ring_rows.append({
                        "lag_min": lmin,
                        "lag_max": lmax,
                        "slot_first": first,
                        "slot_last": last,
                        "offset": offset + r * TILE_BYTES,
                    })
                spans.append(set())
                info["read_beats"][i] = sum(
                    len(spans[2 * k] | spans[2 * k + 1])
                    for k in range(slot_rows // 2))
                offset += ceil_div(info["ring_bytes"][i],
                                   RING_ALIGN) * RING_ALIGN
        self.ring_beam_bytes = offset

    # Flat per-sub-band and per-high-row indices
    def _flatten(self):
        self.sub = {k: [] for k in ("first", "count", "base", "ratio", "start",
                                    "high")}
        hist_index = 0
        ring_index = 0
        for info in self.passes:
            info["sub_base"] = []
            info["high_base"] = []
            for i in self.levels:
                info["sub_base"].append(len(self.sub["first"]))
                row_base = 0
                high_base = 0
                for s in range(self.channels >> i):
                    first = info["first"][i][s]
                    count = info["last"][i][s] - first + 1
                    ratio = self.ratio[i][s]
                    self.sub["first"].append(first)
                    self.sub["count"].append(count)
                    self.sub["base"].append(row_base)
                    self.sub["ratio"].append(ratio)
                    self.sub["start"].append(
                        first * ratio + (1 << (SPLIT_FRAC_BITS - 1)) if i else 0)
                    self.sub["high"].append(high_base if i else 0)
                    row_base += count
                    if i:
                        high_base += (info["last"][i - 1][2 * s + 1] -
                                      info["first"][i - 1][2 * s + 1] + 1)
                if i == 0:
                    info["high_base"].append(0)
                elif i <= info["onchip_last"]:
                    info["high_base"].append(hist_index)
                    hist_index += high_base
                else:
                    info["high_base"].append(ring_index)
                    ring_index += high_base
        assert hist_index == len(self.hist_rows)
        assert ring_index == len(self.ring_rows)

    # Figures quoted by the documentation
    def pass_figures(self, pas):
        info = self.passes[pas]
        on = range(0, info["onchip_last"] + 1)
        off = range(info["onchip_last"] + 1, self.iterations + 1)
        hist_block = sum(2 * info["hist_words"][i] * HIST_WORD_BITS // 8
                         for i in on)
        read = sum(info["read_beats"][i] for i in off)
        write = sum(info["write_beats"][i] for i in off)
        return {
            "adds_on": sum(info["adds"][i] for i in on),
            "adds_off": sum(info["adds"][i] for i in off),
            "hist_block_bytes": hist_block,
            "ring_read_beats": read,
            "ring_write_beats": write,
            "ring_block_bytes": (read + write) * BEAT_BYTES,
            "hist_beam_bits": sum(info["hist_bits"]),
            "hist_beam_words": sum(info["hist_words"]),
            "ring_beam_bytes": sum(
                ceil_div(info["ring_bytes"][i], RING_ALIGN) * RING_ALIGN
                for i in off),
            "bound": info["bound"][self.iterations],
            "bound_lin": info["bound_lin"][self.iterations],
        }


def exact(numerator, denominator):
    """Exact decimal of a fraction with a power-of-two denominator."""
    return format(Decimal(numerator) / Decimal(denominator), ",f")


def merge_passes(rows):
    """Rows of passes 1 and 2 once, when the two passes agree."""
    by_pass = {}
    for row in rows:
        by_pass.setdefault(row[0], []).append(row[1:])
    if by_pass.get(1) != by_pass.get(2):
        return rows
    merged = [row for row in rows if row[0] != 2]
    return [["1 and 2" if row[0] == 1 else row[0]] + row[1:] for row in merged]


def rst_table(header, rows):
    if header[0] == "Pass":
        rows = merge_passes(rows)
    cells = [header] + [[str(c) for c in row] for row in rows]
    widths = [max(len(row[k]) for row in cells) for k in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    out = [rule]
    for n, row in enumerate(cells):
        out.append("  ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip())
        if n == 0:
            out.append(rule)
    out.append(rule)
    return "\n".join(out)


def figure_tables(name):
    """The figure tables of one configuration, as reStructuredText."""
    t = Tables(name)
    tables = {}
    rows = []
    for p, info in enumerate(t.passes):
        for i in t.levels:
            on = i <= info["onchip_last"]
            rows.append([
                p, i, f"{t.channels >> i:,}", f"{info['rows'][i]:,}",
                f"{info['adds'][i]:,}", info["width"][i],
                "on chip" if on else "off chip",
                "" if on or i == 0 else info["shift"][i],
                "" if on or i == 0 else info["scale"][i],
                "" if on or i == 0 else info["code"][i],
                f"{max(info['lag_max'][i]):,}" if i else "",
                noise_range(info["code_sigma"][i]),
            ])
    tables["iterations"] = rst_table(
        ["Pass", "Iteration", "Sub-bands", "Rows", "Adds", "Width", "Engine",
         "Shift", "Scale", "Code scale", "Lmax", "Code sigma"], rows)

    rows = []
    for p in range(NUM_PASSES):
        f = t.pass_figures(p)
        rows.append([
            p, f"1 to {t.passes[p]['onchip_last']}",
            f"{f['adds_on']:,}", f"{f['adds_off']:,}",
            exact(f["hist_block_bytes"], BLOCK),
            exact(f["ring_block_bytes"], BLOCK),
        ])
    tables["split"] = rst_table(
        ["Pass", "On-chip iterations", "Adds on chip", "Adds off chip",
         "History bytes", "Ring bytes"], rows)

    rows = []
    for p in range(NUM_PASSES):
        f = t.pass_figures(p)
        rows.append([p, f"{f['ring_write_beats']:,}",
                     f"{f['ring_read_beats']:,}",
                     f"{f['ring_beam_bytes']:,}"])
    tables["rings"] = rst_table(
        ["Pass", "Write beats per block", "Read beats per block",
         "Ring bytes per beam"], rows)

    rows = []
    for p, info in enumerate(t.passes):
        for i in range(info["onchip_last"] + 1, t.iterations + 1):
            rows.append([p, i, f"{info['high_rows'][i]:,}",
                         info["ring_depth"][i],
                         f"{info['ring_slot_bytes'][i]:,}",
                         f"{info['ring_bytes'][i]:,}",
                         f"{info['write_beats'][i]:,}",
                         f"{info['read_beats'][i]:,}"])
    tables["ring_iterations"] = rst_table(
        ["Pass", "Iteration", "High rows", "Depth", "Slot bytes", "Ring bytes",
         "Write beats", "Read beats"], rows)

    rows = []
    for p in range(NUM_PASSES):
        f = t.pass_figures(p)
        rows.append([p, f"{f['hist_beam_bits']:,}",
                     f"{f['hist_beam_words']:,}",
                     f"{f['hist_beam_words'] * HIST_WORD_BITS * t.beams:,}"])
    tables["history"] = rst_table(
        ["Pass", "Payload bits per beam", "Words per beam",
         "Bits per instance"], rows)

    rows = []
    for p in range(NUM_PASSES):
        f = t.pass_figures(p)
        rows.append([p, f"{f['bound_lin']:,}", f"{f['bound']:,}"])
    tables["bound"] = rst_table(["Pass", "Linear bound", "Full bound"], rows)

    if name == "full":
        tables["budget"] = budget_table(t)
    return t, tables


def totals_table():
    """Per beam-period and per instance totals of both configurations."""
    columns = []
    for name in ("small", "full"):
        t = Tables(name)
        totals = summary(t)
        columns.append([
            exact(totals["adds_on"], 4),
            exact(totals["adds_off"], 4),
            exact(totals["hist_period"], 128),
            exact(totals["ring_period"], 128),
            f"{totals['ring_gbps']:.2f}",
            f"{totals['hist_instance_bytes']:,}",
            f"{totals['ring_instance_bytes']:,}",
        ])
    labels = ["Adds on chip per beam-period",
              "Adds off chip per beam-period",
              "History bytes per beam-period",
              "Ring bytes per beam-period",
              "Ring traffic of all beams (GB/s)",
              "History SRAM per instance (bytes)",
              "Ring region per instance (bytes)"]
    rows = [[label, a, b] for label, a, b in zip(labels, *columns)]
    return rst_table(["Figure", "small", "full"], rows)


def noise_range(limits):
    if limits is None:
        return ""
    return f"{limits[0]:.1f} to {limits[1]:.1f}"


def onchip_rams(t):
    """RAMs whose size follows from the tables: memory, instances, depth, width."""
    overlap = max(max(info["last"][0]) for info in t.passes)
    spec_beats = ceil_div(t.channels, BEAT_BYTES)
    buf_width = max(max(info["width"][:info["onchip_last"] + 1])
                    for info in t.passes)
    off_rows = max(info["rows"][info["onchip_last"]] for info in t.passes)
    lines = ceil_div(t.beams * t.hist_beam_words, HIST_LINE_WORDS)
    tiles = ceil_div(ceil_div(lines, HIST_COLS), HIST_TILE_LINES)
    return [
        ("fdmt on-chip", "history", HIST_COLS * tiles, HIST_TILE_LINES,
         HIST_LINE_WORDS * HIST_WORD_BITS),
        ("fdmt on-chip", "input block buffer", BLOCK + overlap,
         2 * spec_beats, BEAT_BYTES * 8),
        ("fdmt on-chip", "block buffers", ONCHIP_PORTS,
         ceil_div(t.onchip_group_rows(), 2), BLOCK * buf_width),
        ("fdmt off-chip", "iteration buffers", OFFCHIP_BANKS,
         ceil_div(off_rows, 2), BLOCK * WORD_BITS),
    ]


def budget_table(t):
    """Every RAM of one instance in the full configuration."""
    entries = [row + ("tables",) for row in onchip_rams(t)]
    entries += [row + ("RTL",) for row in RTL_SRAM]
    rows = []
    total = 0
    for unit, memory, count, depth, width, basis in entries:
        bits = count * depth * width
        total += bits
        rows.append([unit, memory, f"{count} x {depth:,} x {width:,}",
                     f"{bits:,}", f"{bits / 8 / 1024:,.1f}", basis])
    rows.append(["total", "", "", f"{total:,}", f"{total / 8 / 1024:,.1f}",
                 ""])
    return rst_table(["Unit", "Memory", "Organization", "Bits", "KiB",
                      "Basis"], rows)


def summary(t):
    """Totals per beam-period, as numerators over 4 or 128, and per instance."""
    top = NUM_PASSES - 1
    figs = [t.pass_figures(p) for p in range(NUM_PASSES)]
    weight = [1 << (top - p) for p in range(NUM_PASSES)]
    ring = sum(w * f["ring_block_bytes"] for w, f in zip(weight, figs))
    return {
        "adds_on": sum(w * f["adds_on"] for w, f in zip(weight, figs)),
        "adds_off": sum(w * f["adds_off"] for w, f in zip(weight, figs)),
        "hist_period": sum(w * f["hist_block_bytes"]
                           for w, f in zip(weight, figs)),
        "ring_period": ring,
        "hist_instance_bytes": t.hist_beam_words * HIST_WORD_BITS // 8 *
        t.beams,
        "ring_instance_bytes": t.ring_beam_bytes * t.beams,
        "ring_gbps": ring / (BLOCK << top) * t.beams / (PERIOD_US * 1000.0),
    }


def chan_frac(channels):
    """Share of the sweep at each channel's lower edge, rounded with a tie up."""
    low = Fraction(FREQ_LO_MHZ)
    high = Fraction(FREQ_HI_MHZ)
    values = []
    for c in range(channels):
        edge = low + (high - low) * c / channels
        share = (low ** -2 - edge ** -2) / (low ** -2 - high ** -2)
        values.append(math.floor(share * (1 << SPLIT_FRAC_BITS) + Fraction(1, 2)))
    return values


# SystemVerilog emission
def sv_scalar(name, value):
    return [f"  localparam int unsigned {name} = {value};"]


def wrap(items, indent, limit=100):
    """Comma-separated items, greedily filled to the line limit."""
    lines = []
    line = indent
    for n, item in enumerate(items):
        text = item + ("," if n + 1 < len(items) else "")
        if line != indent and len(line) + 1 + len(text) > limit:
            lines.append(line)
            line = indent
        line += ("" if line == indent else " ") + text
    lines.append(line)
    return lines


def sv_array(name, values):
    head = f"  localparam int unsigned {name}[{len(values)}] = '{{"
    return [head] + wrap([str(v) for v in values], "      ") + ["  };"]


def sv_grid(name, rows):
    head = (f"  localparam int unsigned {name}[{len(rows)}][{len(rows[0])}] = "
            "'{")
    items = ["'{" + ", ".join(str(v) for v in row) + "}" for row in rows]
    lines = [head]
    for n, item in enumerate(items):
        body = wrap(item.split(", "), "      ", 98)
        body[0] = "      " + body[0].lstrip()
        body[-1] += "," if n + 1 < len(items) else ""
        lines += body
    return lines + ["  };"]


def package(t):
    top = t.iterations
    per = lambda key: [info[key] for info in t.passes]
    figs = [t.pass_figures(p) for p in range(NUM_PASSES)]
    maxlag = [[max(info["lag_max"][i]) if i else 0 for i in t.levels]
              for info in t.passes]
    hist_base = [info["high_base"] for info in t.passes]
    lines = [
        f"// FDMT constant tables, {t.name} configuration",
        f"// Generated by {GENERATOR} --config {t.name}; do not edit by hand.",
        "",
        "package mfrb_fdmt_tab_pkg;",
        "",
        "  // verilog_format: off",
        "  // verilator lint_off UNUSEDPARAM",
        "",
        "  // Geometry",
    ]
    lines += sv_scalar("TAB_BEAMS", t.beams)
    lines += sv_scalar("TAB_CHANNELS", t.channels)
    lines += sv_scalar("TAB_DELAYS", t.delays)
    lines += sv_scalar("NUM_ITERATIONS", top)
    lines += sv_scalar("INPUT_OVERLAP", max(max(i["last"][0]) for i in t.passes))
    lines += sv_scalar("SPLIT_FRAC_W", SPLIT_FRAC_BITS)
    lines += sv_scalar("WORD_W", WORD_BITS)
    lines += sv_scalar("CODE_MANT_W", CODE_MANT_BITS)
    lines += sv_scalar("CODE_EXP_MAX", CODE_EXP_MAX)
    lines += sv_scalar("HIST_WORD_W", HIST_WORD_BITS)
    lines += sv_scalar("HIST_BEAM_WORDS", t.hist_beam_words)
    lines += sv_scalar("NUM_HIST_ROWS", len(t.hist_rows))
    lines += sv_scalar("HIST_PAIR_WORDS", max(
        a["words"] + b["words"] for a, b in zip(t.hist_rows, t.hist_rows[1:])))
    lines += sv_scalar("TILE_BYTES", TILE_BYTES)
    lines += sv_scalar("RING_BEAM_BYTES", t.ring_beam_bytes)
    lines += sv_scalar("NUM_RING_ROWS", len(t.ring_rows))
    lines += sv_scalar("NUM_SUB_BANDS", len(t.sub["first"]))
    lines += sv_scalar("ONCHIP_GROUP_ROWS", t.onchip_group_rows())
    lines += sv_scalar("ONCHIP_BANK_WORDS", ceil_div(t.onchip_group_rows(), 2))
    lines += ["", "  // Per pass"]
    lines += sv_array("ONCHIP_LAST", per("onchip_last"))
    lines += sv_array("REPORTED_FIRST", per("reported_first"))
    lines += sv_array("ADDS_ONCHIP", [f["adds_on"] for f in figs])
    lines += sv_array("ADDS_OFFCHIP", [f["adds_off"] for f in figs])
    lines += sv_array("HIST_BLOCK_BYTES", [f["hist_block_bytes"] for f in figs])
    lines += sv_array("RING_BLOCK_BYTES", [f["ring_block_bytes"] for f in figs])
    lines += sv_array("RING_READ_BEATS", [f["ring_read_beats"] for f in figs])
    lines += sv_array("RING_WRITE_BEATS", [f["ring_write_beats"] for f in figs])
    lines += sv_array("HIST_BEAM_BITS", [f["hist_beam_bits"] for f in figs])
    lines += sv_array("BOUND_LINEAR", [f["bound_lin"] for f in figs])
    lines += sv_array("BOUND_FULL", [f["bound"] for f in figs])
    lines += ["", "  // Per pass and iteration"]
    lines += sv_grid("SUB_BASE", per("sub_base"))
    lines += sv_grid("HIGH_BASE", hist_base)
    lines += sv_grid("ROW_TOTAL", per("rows"))
    lines += sv_grid("HIGH_TOTAL", per("high_rows"))
    lines += sv_grid("ITER_ADDS", per("adds"))
    lines += sv_grid("LAG_MAX", maxlag)
    lines += sv_grid("ITER_WIDTH", per("width"))
    lines += sv_grid("WORD_SHIFT", per("shift"))
    lines += sv_grid("WORD_SCALE", per("scale"))
    lines += sv_grid("CODE_SCALE", per("code"))
    lines += sv_grid("HIST_WORDS", per("hist_words"))
    lines += sv_grid("RING_BASE", per("ring_base"))
    lines += sv_grid("RING_DEPTH", per("ring_depth"))
    lines += sv_grid("RING_SLOT_BYTES", per("ring_slot_bytes"))
    lines += sv_grid("RING_READ_BEATS_ITER", per("read_beats"))
    lines += sv_grid("RING_WRITE_BEATS_ITER", per("write_beats"))
    lines += ["", "  // Per sub-band"]
    lines += sv_array("SUB_ROW_FIRST", t.sub["first"])
    lines += sv_array("SUB_ROW_COUNT", t.sub["count"])
    lines += sv_array("SUB_ROW_BASE", t.sub["base"])
    lines += sv_array("SUB_HIGH_BASE", t.sub["high"])
    lines += sv_array("SUB_SPLIT_RATIO", t.sub["ratio"])
    lines += sv_array("SUB_SPLIT_START", t.sub["start"])
    lines += ["", "  // Per on-chip high row"]
    for key, name in (("lag_min", "HIST_LAG_MIN"), ("lag_max", "HIST_LAG_MAX"),
                      ("offset", "HIST_OFFSET"), ("width", "HIST_WIDTH"),
                      ("words", "HIST_ROW_WORDS")):
        lines += sv_array(name, [r[key] for r in t.hist_rows])
    lines += ["", "  // Per off-chip high row"]
    for key, name in (("lag_min", "RING_LAG_MIN"), ("lag_max", "RING_LAG_MAX"),
                      ("slot_first", "RING_SLOT_FIRST"),
                      ("slot_last", "RING_SLOT_LAST"),
                      ("offset", "RING_OFFSET")):
        lines += sv_array(name, [r[key] for r in t.ring_rows])
    lines += ["", "  // Per channel, for the pulse injector"]
    lines += sv_scalar("INJ_FRAC_W", SPLIT_FRAC_BITS)
    lines += sv_array("INJ_CHAN_FRAC", chan_frac(t.channels))
    lines += ["", "  // verilator lint_on UNUSEDPARAM", "  // verilog_format: on", "",
              "endpackage", ""]
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--config", choices=sorted(CONFIGS), required=True)
    parser.add_argument("--out", help="package file to write")
    parser.add_argument("--figures", action="store_true",
                        help="print the documentation tables")
    args = parser.parse_args(argv)

    print(f"mfrb_fdmt_gen: building {args.config} tables")
    t, tables = figure_tables(args.config)
    totals = summary(t)
    print(f"  history {totals['hist_instance_bytes']:,} bytes per instance")
    print(f"  rings {totals['ring_instance_bytes']:,} bytes per instance, "
          f"{totals['ring_gbps']:.2f} GB/s")
    for p in range(NUM_PASSES):
        f = t.pass_figures(p)
        print(f"  pass {p}: adds {f['adds_on']:,} on chip and "
              f"{f['adds_off']:,} off chip per beam-sample, "
              f"{exact(f['hist_block_bytes'], BLOCK)} history and "
              f"{exact(f['ring_block_bytes'], BLOCK)} ring bytes")
    print(f"  split ratio tie margin {t.min_tie_margin:.6f}")
    if args.figures:
        for key, text in tables.items():
            print(f"\n[{key}]\n{text}")
        print(f"\n[totals]\n{totals_table()}")
    if args.out:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.write(package(t))
        print(f"  wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
