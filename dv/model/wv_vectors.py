#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

import wv_numerics as wn

NUM_TOWERS = 256
VECTOR_MAGIC = 0x57565643
FIXED_SCALE = 1 << 24
COEF_NAMES = ("a_s", "a_c", "b_s", "b_c", "ped_s", "ped_c")

COEF_LEVELS = np.array([0, 1, 4095, 4096, 8191, 8192, 12288, 16382, 16383])
PED_LEVELS = np.array([0, 1, 100, 511, 512, 1022, 1023])


class SolverCase:
    def __init__(self, name):
        self.name = name
        self.sets = []
        self.ticks = []

    def add_set(self, coefficients):
        for key in COEF_NAMES:
            values = np.asarray(coefficients[key], dtype=np.int64)
            if values.shape != (NUM_TOWERS,):
                raise ValueError(f"{self.name}: {key} needs {NUM_TOWERS} towers")
        if np.any(coefficients["ped_s"] > wn.PED_MAX) or np.any(coefficients["ped_c"] > wn.PED_MAX):
            raise ValueError(f"{self.name}: pedestal out of range")
        self.sets.append({key: np.asarray(coefficients[key], dtype=np.int64) for key in COEF_NAMES})
        return len(self.sets) - 1

    def add_tick(self, set_index, s_raw, c_raw, e_true=None, f_true=None, coef_slack=(0.0, 0.0)):
        s_raw = np.asarray(s_raw, dtype=np.int64)
        c_raw = np.asarray(c_raw, dtype=np.int64)
        if np.any((s_raw < 0) | (s_raw > wn.RAW_MAX) | (c_raw < 0) | (c_raw > wn.RAW_MAX)):
            raise ValueError(f"{self.name}: raw value out of range")
        if self.ticks and set_index < self.ticks[-1]["set"]:
            raise ValueError(f"{self.name}: ticks must follow their sets in order")
        self.ticks.append({"set": set_index, "s": s_raw, "c": c_raw, "e_true": e_true, "f_true": f_true,
                           "coef_slack": coef_slack})


def to_fixed(value, rounding):
    scaled = rounding(value * FIXED_SCALE)
    return int(scaled) & ((1 << 64) - 1)


def tick_lines(case, tick):
    coef = case.sets[tick["set"]]
    args = (tick["s"], tick["c"], coef["a_s"], coef["a_c"], coef["b_s"], coef["b_c"], coef["ped_s"], coef["ped_c"])
    e_out, f_out, sat = wn.solve_exact(*args)
    _, _, e_ref, f_ref = wn.solve_double(*args)

    # the exact solve must sit within half an LSB of the double solve
    if np.any(np.abs(e_out - e_ref) > 0.5) or np.any(np.abs(f_out - f_ref) > 0.5):
        raise AssertionError(f"{case.name}: exact and double solves disagree")

    shower = tick["e_true"] is not None
    if shower:
        s = tick["s"] - coef["ped_s"]
        c = tick["c"] - coef["ped_c"]
        sum_e = (coef["a_s"] + coef["a_c"]) * wn.LSB + tick["coef_slack"][0]
        sum_f = (coef["b_s"] + coef["b_c"]) * wn.LSB + tick["coef_slack"][1]
        bound_e = wn.shower_bound(sum_e, s, c)
        bound_f = wn.shower_bound_f(sum_e, sum_f, s, c)

        # the model itself has to meet the bound, or the stated bound is wrong
        if np.any(np.abs(e_out - tick["e_true"]) > bound_e) or np.any(np.abs(f_out - tick["f_true"]) > bound_f):
            raise AssertionError(f"{case.name}: model outside the shower bound")

    lines = []
    for tower in range(NUM_TOWERS):
        head = int(tick["s"][tower]) << 49
        head |= int(tick["c"][tower]) << 34
        head |= int(e_out[tower]) << 18
        head |= int(f_out[tower]) << 2
        head |= int(sat[tower]) << 1
        head |= int(shower)
        fields = [head, to_fixed(e_ref[tower], math.floor), to_fixed(f_ref[tower], math.floor)]
        if shower:
            fields.append(to_fixed(tick["e_true"][tower], round))
            fields.append(to_fixed(tick["f_true"][tower], round))
            fields.append(to_fixed(bound_e[tower], math.ceil))
            fields.append(to_fixed(bound_f[tower], math.ceil))
        else:
            fields.extend([0, 0, 0, 0])
        lines.append("".join(f"{field:016x}" for field in fields))
    return lines


def write_case(case, out_dir):
    os.makedirs(out_dir, exist_ok=True)
    prefix = os.path.join(out_dir, case.name)

    with open(prefix + "_coef.hex", "w") as coef_file:
        for coef in case.sets:
            for tower in range(NUM_TOWERS):
                word = 0
                for key, width in zip(COEF_NAMES, (14, 14, 14, 14, 10, 10)):
                    word = (word << width) | int(coef[key][tower])
                coef_file.write(f"{word:019x}\n")

    with open(prefix + "_ticks.hex", "w") as tick_file:
        for tick in case.ticks:
            tick_file.write("\n".join(tick_lines(case, tick)) + "\n")

    # the meta file is written last, so make can use it as the target
    with open(prefix + "_meta.hex", "w") as meta_file:
        meta_file.write(f"{VECTOR_MAGIC:08x}\n{len(case.sets):08x}\n{len(case.ticks):08x}\n")
        for tick in case.ticks:
            meta_file.write(f"{tick['set']:08x}\n")


def random_coefficients(rng, low=0, high=wn.COEF_MAX):
    coef = {key: rng.integers(low, high + 1, NUM_TOWERS) for key in COEF_NAMES[:4]}
    coef["ped_s"] = rng.integers(0, wn.PED_MAX + 1, NUM_TOWERS)
    coef["ped_c"] = rng.integers(0, wn.PED_MAX + 1, NUM_TOWERS)
    return coef


def corner_raw(rng, ped):
    choices = np.stack(
        [
            np.zeros(NUM_TOWERS, dtype=np.int64),
            np.ones(NUM_TOWERS, dtype=np.int64),
            ped - 1,
            ped,
            ped + 1,
            np.full(NUM_TOWERS, 16383),
            np.full(NUM_TOWERS, 16384),
            np.full(NUM_TOWERS, wn.RAW_MAX - 1),
            np.full(NUM_TOWERS, wn.RAW_MAX),
            rng.integers(0, wn.RAW_MAX + 1, NUM_TOWERS),
        ]
    )
    pick = rng.integers(0, choices.shape[0], NUM_TOWERS)
    return np.clip(choices[pick, np.arange(NUM_TOWERS)], 0, wn.RAW_MAX)


def build_corner(rng):
    case = SolverCase("solver_corner")
    full = np.full(NUM_TOWERS, wn.COEF_MAX)
    zero = np.zeros(NUM_TOWERS, dtype=np.int64)
    patterns = [
        (zero, zero, zero, zero),
        (full, full, full, full),
        (full, zero, zero, full),
        (zero, full, full, zero),
    ]
    for pattern in patterns:
        coef = dict(zip(COEF_NAMES[:4], pattern))
        coef["ped_s"] = PED_LEVELS[rng.integers(0, len(PED_LEVELS), NUM_TOWERS)]
        coef["ped_c"] = PED_LEVELS[rng.integers(0, len(PED_LEVELS), NUM_TOWERS)]
        case.add_set(coef)
    for _ in range(3):
        coef = {key: COEF_LEVELS[rng.integers(0, len(COEF_LEVELS), NUM_TOWERS)] for key in COEF_NAMES[:4]}
        coef["ped_s"] = PED_LEVELS[rng.integers(0, len(PED_LEVELS), NUM_TOWERS)]
        coef["ped_c"] = PED_LEVELS[rng.integers(0, len(PED_LEVELS), NUM_TOWERS)]
        case.add_set(coef)
    for set_index, coef in enumerate(case.sets):
        for _ in range(4):
            case.add_tick(set_index, corner_raw(rng, coef["ped_s"]), corner_raw(rng, coef["ped_c"]))
    return case


def build_random(rng):
    case = SolverCase("solver_random")
    for set_index in range(4):
        case.add_set(random_coefficients(rng))
        for _ in range(6):
            case.add_tick(set_index, rng.integers(0, wn.RAW_MAX + 1, NUM_TOWERS), rng.integers(0, wn.RAW_MAX + 1, NUM_TOWERS))

    # coefficients of a real detector, inputs with small values weighted up
    for _ in range(2):
        h_s, h_c = wn.draw_responses(rng, NUM_TOWERS)
        exact = wn.exact_coefficients(h_s, h_c)
        coef = dict(zip(COEF_NAMES[:4], (wn.program_coefficient(exact[0]), wn.program_coefficient(exact[1]),
                                         wn.program_coefficient(exact[2]), wn.program_coefficient(exact[3]))))
        coef["ped_s"] = rng.integers(0, wn.PED_MAX + 1, NUM_TOWERS)
        coef["ped_c"] = rng.integers(0, wn.PED_MAX + 1, NUM_TOWERS)
        set_index = case.add_set(coef)
        for _ in range(6):
            scale = rng.choice([64, 1024, 8192, wn.RAW_MAX + 1], NUM_TOWERS)
            s_raw = np.minimum(rng.integers(0, scale) + coef["ped_s"], wn.RAW_MAX)
            c_raw = np.minimum(rng.integers(0, scale) + coef["ped_c"], wn.RAW_MAX)
            case.add_tick(set_index, s_raw, c_raw)
    return case


def build_negative(rng):
    case = SolverCase("solver_negative")
    for set_index in range(3):
        coef = {
            "a_s": rng.integers(8192, wn.COEF_MAX + 1, NUM_TOWERS),
            "a_c": rng.integers(1638, 8192, NUM_TOWERS),
            "b_s": rng.integers(819, 8192, NUM_TOWERS),
            "b_c": rng.integers(8192, wn.COEF_MAX + 1, NUM_TOWERS),
            "ped_s": rng.integers(64, wn.PED_MAX + 1, NUM_TOWERS),
            "ped_c": rng.integers(64, wn.PED_MAX + 1, NUM_TOWERS),
        }
        if set_index == 0:
            # the review's case: aS 1.6, aC 0.6, pedestals 100, S 1100, C 90
            coef["a_s"][0] = wn.program_coefficient(1.6)
            coef["a_c"][0] = wn.program_coefficient(0.6)
            coef["ped_s"][0] = 100
            coef["ped_c"][0] = 100
        case.add_set(coef)
        for tick in range(4):
            below_c = rng.integers(1, np.minimum(coef["ped_c"], 300) + 1)
            c_raw = coef["ped_c"] - below_c
            mode = rng.integers(0, 4, NUM_TOWERS)
            s_raw = np.select(
                [mode == 0, mode == 1, mode == 2],
                [
                    coef["ped_s"] - rng.integers(0, np.minimum(coef["ped_s"], 50) + 1),
                    coef["ped_s"] + rng.integers(0, 40, NUM_TOWERS),
                    coef["ped_s"] + rng.integers(0, 3000, NUM_TOWERS),
                ],
                rng.integers(0, wn.RAW_MAX + 1, NUM_TOWERS),
            )
            if set_index == 0 and tick == 0:
                s_raw[0] = 1100
                c_raw[0] = 90
            case.add_tick(set_index, np.clip(s_raw, 0, wn.RAW_MAX), c_raw)
    return case


def random_pool(rng, size):
    pool = {key: rng.integers(0, wn.COEF_MAX + 1, size) for key in COEF_NAMES[:4]}
    pool["ped_s"] = rng.integers(0, wn.PED_MAX + 1, size)
    pool["ped_c"] = rng.integers(0, wn.PED_MAX + 1, size)
    pool["s"] = rng.integers(0, wn.RAW_MAX + 1, size)
    pool["c"] = rng.integers(0, wn.RAW_MAX + 1, size)
    return pool


def aim_e(rng, pool, low, high):
    """Moves C so that e lands in [low, high) where the raw range allows."""
    target = rng.integers(low, high, len(pool["s"]))
    s = pool["s"] - pool["ped_s"]
    a_c = np.maximum(pool["a_c"], 1)
    c = np.rint((pool["a_s"] * s - target) / a_c).astype(np.int64)
    pool["a_c"] = a_c
    pool["c"] = np.clip(c + pool["ped_c"], 0, wn.RAW_MAX)
    return pool


def aim_f(rng, pool, low, high, relative_to_e):
    """Moves bC so that f lands in [low, high), or that far from e."""
    s = pool["s"] - pool["ped_s"]
    c = np.maximum(pool["c"] - pool["ped_c"], 1)
    pool["c"] = c + pool["ped_c"]
    target = rng.integers(low, high, len(s))
    if relative_to_e:
        target = target + pool["a_s"] * s - pool["a_c"] * c
    b_c = np.rint((target + pool["b_s"] * s) / c).astype(np.int64)
    pool["b_c"] = np.clip(b_c, 0, wn.COEF_MAX)
    return pool


def clamp_pool(rng, size):
    one = 1 << wn.COEF_FRAC
    top = (wn.E_MAX + 1) * one

    # large S and C under its pedestal reach past the top of the E field
    high = random_pool(rng, size)
    high["a_s"] = rng.integers(15000, wn.COEF_MAX + 1, size)
    high["a_c"] = rng.integers(4000, wn.COEF_MAX + 1, size)
    high["ped_s"] = rng.integers(0, 64, size)
    high["ped_c"] = rng.integers(600, wn.PED_MAX + 1, size)
    high["s"] = rng.integers(30000, wn.RAW_MAX + 1, size)
    high["c"] = rng.integers(0, 600, size)

    parts = [
        random_pool(rng, size),
        high,
        aim_e(rng, random_pool(rng, size), -2 * one, 2 * one),
        aim_e(rng, high.copy(), top - 3 * one, top + 2 * one),
        aim_f(rng, random_pool(rng, size), -2 * one, 2 * one, False),
        aim_f(rng, random_pool(rng, size), -3 * one, 3 * one, True),
    ]
    return {key: np.concatenate([part[key] for part in parts]) for key in parts[0]}


def build_clamp(rng):
    case = SolverCase("solver_clamp")
    pool = clamp_pool(rng, 1 << 18)
    s = pool["s"] - pool["ped_s"]
    c = pool["c"] - pool["ped_c"]
    e = pool["a_s"] * s - pool["a_c"] * c
    f = pool["b_c"] * c - pool["b_s"] * s
    one = 1 << wn.COEF_FRAC
    half = one >> 1
    top = (wn.E_MAX + 1) * one
    categories = [
        e < -one,
        (e >= -one) & (e < one),
        (e > top - 2 * one) & (e < top + one),
        e >= top + one,
        (e > 0) & (f < -one),
        (f >= -one) & (f < one) & (e > one),
        (f > e + one) & (e > 0),
        (np.abs(f - e) < 2 * one) & (e > 0),
        (e & (one - 1)) == half,
        (e & (one - 1)) == half - 1,
        (f & (one - 1)) == half,
        (f & (one - 1)) == half - 1,
    ]
    picks = []
    for mask in categories:
        index = np.flatnonzero(mask)
        if len(index) < 128:
            raise AssertionError(f"{case.name}: too few pool hits for a clamp category")
        picks.append(rng.choice(index, 128, replace=False))
    picks = np.concatenate(picks)
    rng.shuffle(picks)
    for start in range(0, len(picks), NUM_TOWERS):
        chosen = picks[start:start + NUM_TOWERS]
        set_index = case.add_set({key: pool[key][chosen] for key in COEF_NAMES})
        case.add_tick(set_index, pool["s"][chosen], pool["c"][chosen])
    return case


def build_sat(rng):
    case = SolverCase("solver_sat")
    for set_index in range(3):
        coef = random_coefficients(rng) if set_index else random_coefficients(rng, 8192, wn.COEF_MAX)
        case.add_set(coef)
        for _ in range(4):
            mode = rng.integers(0, 5, NUM_TOWERS)
            s_raw = rng.integers(0, wn.RAW_MAX + 1, NUM_TOWERS)
            c_raw = rng.integers(0, wn.RAW_MAX + 1, NUM_TOWERS)
            s_raw[(mode == 0) | (mode == 2)] = wn.RAW_MAX
            c_raw[(mode == 1) | (mode == 2)] = wn.RAW_MAX
            s_raw[mode == 3] = wn.RAW_MAX - 1
            c_raw[mode == 3] = wn.RAW_MAX - 1
            case.add_tick(set_index, s_raw, c_raw)
    return case


def build_shower(rng):
    case = SolverCase("solver_shower")
    for set_index in range(4):
        h_s, h_c = wn.draw_responses(rng, NUM_TOWERS)
        exact = wn.exact_coefficients(h_s, h_c)
        programmed = [wn.program_coefficient(value) for value in exact]
        coef = dict(zip(COEF_NAMES[:4], programmed))
        coef["ped_s"] = PED_LEVELS[rng.integers(0, len(PED_LEVELS), NUM_TOWERS)]
        coef["ped_c"] = rng.integers(0, wn.PED_MAX + 1, NUM_TOWERS)
        case.add_set(coef)

        # the bound names the coefficients without saying exact or programmed, so take the larger sum
        slack_e = np.maximum(exact[0] + exact[1] - (programmed[0] + programmed[1]) * wn.LSB, 0.0)
        slack_f = np.maximum(exact[2] + exact[3] - (programmed[2] + programmed[3]) * wn.LSB, 0.0)

        for tick in range(6):
            if tick == 0:
                fem = np.linspace(0.0, 1.0, NUM_TOWERS)
            else:
                fem = np.select([rng.random(NUM_TOWERS) < 0.2, rng.random(NUM_TOWERS) < 0.25],
                                [np.zeros(NUM_TOWERS), np.ones(NUM_TOWERS)], rng.random(NUM_TOWERS))
            e_max = wn.largest_true_energy(fem, h_s, h_c, coef["ped_s"], coef["ped_c"])
            mode = rng.integers(0, 5, NUM_TOWERS)
            e_true = np.select(
                [mode == 0, mode == 1, mode == 2, mode == 3],
                [
                    np.floor(rng.random(NUM_TOWERS) * e_max),
                    rng.random(NUM_TOWERS) * e_max,
                    rng.random(NUM_TOWERS) * 40.0,
                    e_max,
                ],
                np.zeros(NUM_TOWERS),
            )
            s_raw, c_raw, f_true = wn.shower_inputs(e_true, fem, h_s, h_c, coef["ped_s"], coef["ped_c"])
            case.add_tick(set_index, s_raw, c_raw, e_true, f_true, (slack_e, slack_f))
    return case


def local_maxima(value, size):
    """Core centres whose window sum of the given size beats the earlier and ties the later neighbours."""
    half = size // 2
    sums = np.zeros((16, 16), dtype=np.int64)
    for row in range(2, 14):
        for col in range(2, 14):
            sums[row, col] = value[row - half:row + half + 1, col - half:col + half + 1].sum()
    found = []
    for row in range(3, 13):
        for col in range(3, 13):
            earlier = [sums[row - 1, col - 1], sums[row - 1, col], sums[row - 1, col + 1], sums[row, col - 1]]
            later = [sums[row, col + 1], sums[row + 1, col - 1], sums[row + 1, col], sums[row + 1, col + 1]]
            if sums[row, col] > 0 and all(sums[row, col] > v for v in earlier) and all(sums[row, col] >= v for v in later):
                found.append((row, col))
    return found


def write_top_shower(out_dir, rng):
    """Isolated noise-free showers for the top level, four per tick."""
    name = "top_shower"
    ticks = 24
    h_s, h_c = wn.draw_responses(rng, NUM_TOWERS)
    exact = wn.exact_coefficients(h_s, h_c)
    programmed = [wn.program_coefficient(value) for value in exact]
    coef = dict(zip(COEF_NAMES[:4], programmed))
    coef["ped_s"] = rng.integers(0, wn.PED_MAX + 1, NUM_TOWERS)
    coef["ped_c"] = rng.integers(0, wn.PED_MAX + 1, NUM_TOWERS)
    sum_e = np.maximum(exact[0] + exact[1], (programmed[0] + programmed[1]) * wn.LSB)
    sum_f = np.maximum(exact[2] + exact[3], (programmed[2] + programmed[3]) * wn.LSB)

    # showers in rows and columns 5 to 13, each pair at least six apart in row or column, so that
    # every 5 x 5 window and its neighbours hold one shower at most and each plateau keeps its
    # top-left maximum in the core
    showers = 4
    raw_lines = []
    truth_lines = []
    for tick in range(ticks):
        s_raw = coef["ped_s"].copy()
        c_raw = coef["ped_c"].copy()
        while True:
            places = rng.integers(5, 14, (showers, 2))
            apart = [max(abs(places[i] - places[j])) >= 6 for i in range(showers) for j in range(i)]
            if all(apart):
                break
        for row, col in places.tolist():
            tower = row * 16 + col
            choice = rng.integers(0, 4)
            fem = (0.0, 1.0, float(rng.random()), float(rng.random()))[choice]
            limit = float(wn.largest_true_energy(fem, h_s[tower], h_c[tower], coef["ped_s"][tower],
                                                 coef["ped_c"][tower]))
            e_true = 20.0 + rng.random() * (limit - 20.0)
            if rng.random() < 0.3:
                e_true = float(np.floor(e_true))
            s_one, c_one, f_true = wn.shower_inputs(np.array([e_true]), np.array([fem]), h_s[tower],
                                                    h_c[tower], coef["ped_s"][tower],
                                                    coef["ped_c"][tower])
            s_raw[tower] = s_one[0]
            c_raw[tower] = c_one[0]
            args = [np.array([value]) for value in (s_one[0], c_one[0])]
            args += [np.array([coef[key][tower]]) for key in COEF_NAMES]
            e_out, f_out, _ = wn.solve_exact(*args)
            s = s_one[0] - coef["ped_s"][tower]
            c = c_one[0] - coef["ped_c"][tower]
            bound_e = float(wn.shower_bound(sum_e[tower], s, c))
            bound_f = float(wn.shower_bound_f(sum_e[tower], sum_f[tower], s, c))
            if abs(e_out[0] - e_true) > bound_e or abs(f_out[0] - f_true[0]) > bound_f:
                raise AssertionError(f"{name}: model outside the shower bound")
            head = (row << 60) | (col << 56)
            fields = [head, to_fixed(e_true, round), to_fixed(f_true[0], round),
                      to_fixed(bound_e, math.ceil), to_fixed(bound_f, math.ceil)]
            truth_lines.append("".join(f"{field:016x}" for field in fields))
        # each shower must give one jet and one cluster, at the top left of its plateaus
        e_map, _, _ = wn.solve_exact(s_raw, c_raw, *(coef[key] for key in COEF_NAMES))
        e_map = e_map.reshape(16, 16)
        placed = sorted(tuple(place) for place in places.tolist())
        if local_maxima(e_map, 5) != [(row - 2, col - 2) for row, col in placed] or \
                local_maxima(e_map, 3) != [(row - 1, col - 1) for row, col in placed]:
            raise AssertionError(f"{name}: showers do not give one candidate each")
        raw_lines.extend(f"{(int(s_raw[tower]) << 15) | int(c_raw[tower]):08x}" for tower in range(NUM_TOWERS))

    os.makedirs(out_dir, exist_ok=True)
    prefix = os.path.join(out_dir, name)
    with open(prefix + "_coef.hex", "w") as coef_file:
        for tower in range(NUM_TOWERS):
            word = 0
            for key, width in zip(COEF_NAMES, (14, 14, 14, 14, 10, 10)):
                word = (word << width) | int(coef[key][tower])
            coef_file.write(f"{word:019x}\n")
    with open(prefix + "_ticks.hex", "w") as tick_file:
        tick_file.write("\n".join(raw_lines) + "\n")
    with open(prefix + "_truth.hex", "w") as truth_file:
        truth_file.write("\n".join(truth_lines) + "\n")
    with open(prefix + "_meta.hex", "w") as meta_file:
        meta_file.write(f"{VECTOR_MAGIC:08x}\n{ticks:08x}\n{showers:08x}\n")


TOP_CASES = {
    "top_shower": (write_top_shower, 21),
}

SOLVER_CASES = {
    "solver_corner": (build_corner, 11),
    "solver_random": (build_random, 12),
    "solver_negative": (build_negative, 13),
    "solver_clamp": (build_clamp, 14),
    "solver_sat": (build_sat, 15),
    "solver_shower": (build_shower, 16),
}


def main():
    parser = argparse.ArgumentParser(description="write the solver test vectors")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--case", action="append", help="case name (default: every case)")
    args = parser.parse_args()

    names = args.case or sorted(SOLVER_CASES) + sorted(TOP_CASES)
    for name in names:
        if name in SOLVER_CASES:
            builder, seed = SOLVER_CASES[name]
            write_case(builder(np.random.default_rng(seed)), args.out)
        elif name in TOP_CASES:
            writer, seed = TOP_CASES[name]
            writer(args.out, np.random.default_rng(seed))
        else:
            sys.exit(f"unknown case {name}")


if __name__ == "__main__":
    main()
