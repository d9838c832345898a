#!/usr/bin/env python3
"""Alpha vectors of the correlator's pass core; the record layout is in the pass core bench's README."""
import argparse
import os

import numpy as np

NUM_JETS = 8
NUM_EG = 8
NUM_OBJECTS = NUM_JETS + NUM_EG
EG_FIRST = NUM_JETS
NUM_TRACKS = 16
PASS_SPACING = 16

COORD_MAX = 63
GRID_MAX = 15
DR2_LIMIT = 2 * (COORD_MAX - 1) ** 2
DR2_FIELD_MAX = (1 << 13) - 1
PT_MAX = (1 << 16) - 1
ALPHA_PT_MAX = 1023
Z_MIN = -512
Z_MAX = 511
J_MAX = (1 << 21) - 1
G_MAX = (1 << 20) - 1
ALPHA_LIMIT = 1 << 32
GUARD_BITS = 2
ALPHA_SUM_LIMIT = 1 << 34
LINKED_LIMIT = 1 << 20

VECTOR_MAGIC = 0x57504641
SETTINGS = ("puppi_en", "out_lane_id", "dz_max", "quality_min", "r_em2", "r_had2", "r0_2", "rmin2",
            "track_pt_max", "ele_tol_shift", "photon_pt_min", "neutral_pt_min", "out_pt_min",
            "alpha_zero_photon", "slope_photon", "alpha_zero_neutral", "slope_neutral")
SETTING_WIDTHS = (1, 4, 10, 3, 13, 13, 13, 13, 16, 5, 21, 21, 21, 8, 8, 8, 8)
RECORD_WORDS = 1 + len(SETTINGS) + NUM_OBJECTS + NUM_TRACKS + 5 * NUM_OBJECTS

# INV(m) = round(2^15 / (m + 0.5)); the quotient is never halfway, so rounding in double
# precision is exact
MANTISSAS = np.arange(128, 256)
INVERSE = np.floor(2.0 ** 15 / (MANTISSAS + 0.5) + 0.5).astype(np.int64)
assert np.all((INVERSE >= 128) & (INVERSE <= 255))
assert np.all(np.abs(2.0 ** 15 / (MANTISSAS + 0.5) - INVERSE) < 0.5)


def default_settings():
    return {"puppi_en": 1, "out_lane_id": 0xB, "dz_max": 32, "quality_min": 1, "r_em2": 4,
            "r_had2": 64, "r0_2": 144, "rmin2": 1, "track_pt_max": PT_MAX, "ele_tol_shift": 2,
            "photon_pt_min": 1, "neutral_pt_min": 1, "out_pt_min": 1, "alpha_zero_photon": 64,
            "slope_photon": 64, "alpha_zero_neutral": 64, "slope_neutral": 64}


def alpha_term(pt, distance):
    """Integer term of the PUPPI sum in units of 2^-10, by the specification's formula."""
    p = min(pt, ALPHA_PT_MAX)
    e = distance.bit_length() - 1
    mantissa = (distance << 7) >> e
    return (p * p * int(INVERSE[mantissa - 128]) << GUARD_BITS) >> e


def alpha_bound(alpha_double):
    """Accuracy rule of alpha, max(1 % of the exact sum, 1/16), in units of 2^-8."""
    return np.maximum(0.01 * alpha_double, 16.0)


class Pass:
    def __init__(self, spacing=PASS_SPACING):
        self.spacing = spacing
        self.settings = default_settings()
        self.vertex_valid = 1
        self.vertex_z = 0
        # valid, row, col, energy
        self.objects = np.zeros((NUM_OBJECTS, 4), dtype=np.int64)
        # valid, pt, eta, phi, z0, quality, charge
        self.tracks = np.zeros((NUM_TRACKS, 7), dtype=np.int64)

    def set_object(self, index, row, col, energy, valid=1):
        self.objects[index] = (valid, row, col, energy)

    def set_track(self, index, pt, eta, phi, z0=None, quality=7, charge=0, valid=1):
        if z0 is None:
            z0 = self.vertex_z
        self.tracks[index] = (valid, pt, eta, phi, z0, quality, charge)


def evaluate(case_pass):
    """Linked pT, alpha (integer and double) and residuals of one pass."""
    settings = case_pass.settings
    objects = case_pass.objects
    tracks = case_pass.tracks
    valid = objects[:, 0] == 1
    eta_object = 4 * objects[:, 2] + 2
    phi_object = 4 * objects[:, 1] + 2
    distance = (tracks[:, 2, None] - eta_object[None, :]) ** 2 + (tracks[:, 3, None] - phi_object[None, :]) ** 2

    used = (tracks[:, 0] == 1) & (tracks[:, 5] >= settings["quality_min"])
    dz = np.abs(tracks[:, 4] - case_pass.vertex_z)
    primary = used & ((case_pass.vertex_valid == 0) | (dz <= settings["dz_max"]))

    linked = np.zeros(NUM_OBJECTS, dtype=np.int64)
    fake = np.zeros(NUM_TRACKS, dtype=bool)
    for j in range(NUM_TRACKS):
        if not used[j]:
            continue
        link = -1
        for first, last, window in ((EG_FIRST, NUM_OBJECTS, settings["r_em2"]), (0, NUM_JETS, settings["r_had2"])):
            for k in range(first, last):
                if valid[k] and distance[j, k] <= window and (link < 0 or distance[j, k] < distance[j, link]):
                    link = k
            if link >= 0:
                break
        if link >= 0:
            linked[link] += tracks[j, 1]
        elif tracks[j, 1] > settings["track_pt_max"]:
            fake[j] = True

    window = (distance >= 1) & (distance >= settings["rmin2"]) & (distance <= settings["r0_2"])
    window &= (primary & ~fake)[:, None] & valid[None, :]
    p = np.minimum(tracks[:, 1], ALPHA_PT_MAX).astype(np.float64)
    safe = np.where(distance > 0, distance, 1).astype(np.float64)
    alpha_double = np.where(window, (p * p * 256.0)[:, None] / safe, 0.0).sum(axis=0)
    alpha_sum = np.zeros(NUM_OBJECTS, dtype=np.int64)
    terms = window.sum(axis=0)
    for j, i in zip(*np.nonzero(window)):
        alpha_sum[i] += alpha_term(int(tracks[j, 1]), int(distance[j, i]))
    alpha = alpha_sum >> GUARD_BITS

    # residuals, in double precision
    energy = objects[:, 3].astype(np.float64)
    linked_double = linked.astype(np.float64)
    residual = np.zeros(NUM_OBJECTS)
    for k in range(EG_FIRST, NUM_OBJECTS):
        if valid[k]:
            residual[k] = energy[k] - linked_double[k]
    for k in range(NUM_JETS):
        if not valid[k]:
            continue
        subtracted = 0.0
        for m in range(EG_FIRST, NUM_OBJECTS):
            if valid[m] and abs(objects[m, 1] - objects[k, 1]) <= 2 and abs(objects[m, 2] - objects[k, 2]) <= 2:
                subtracted += max(energy[m], linked_double[m])
        residual[k] = energy[k] - linked_double[k] - subtracted
    clamped = np.maximum(residual, 0.0)

    # field widths and the accuracy rule
    if np.any(alpha_sum >= ALPHA_SUM_LIMIT) or np.any(alpha >= ALPHA_LIMIT) or np.any(linked >= LINKED_LIMIT):
        raise AssertionError("alpha, its sum or a linked sum overflows its field")
    outside = np.abs(alpha - alpha_double) > alpha_bound(alpha_double)
    if np.any(outside):
        i = int(np.argmax(outside))
        raise AssertionError(f"integer alpha {alpha[i]} of object {i} outside the accuracy rule, "
                             f"exact {alpha_double[i]:.3f}")
    return linked, alpha, alpha_double, residual, clamped, terms


def double_bits(value):
    return int(np.float64(value).view(np.uint64))


def calo_word(index, obj):
    valid, row, col, energy = (int(field) for field in obj)
    if index < EG_FIRST:
        return energy | row << 21 | col << 25 | valid << 30
    return energy | row << 40 | col << 44 | valid << 50


def track_word(index, track, case_pass):
    valid, pt, eta, phi, z0, quality, charge = (int(field) for field in track)
    word = pt | eta << 16 | phi << 22 | (z0 & 0x3FF) << 28 | quality << 38 | charge << 41 | valid << 42
    if index == 0:
        word |= (case_pass.vertex_z & 0x3FF) << 43 | case_pass.vertex_valid << 53
    return word


def record(case_pass):
    linked, alpha, alpha_double, residual, clamped, _ = evaluate(case_pass)
    words = [case_pass.spacing]
    for name, width in zip(SETTINGS, SETTING_WIDTHS):
        value = case_pass.settings[name]
        if not 0 <= value < 1 << width:
            raise ValueError(f"setting {name} = {value} does not fit {width} bits")
        words.append(value)
    words += [calo_word(i, case_pass.objects[i]) for i in range(NUM_OBJECTS)]
    words += [track_word(j, case_pass.tracks[j], case_pass) for j in range(NUM_TRACKS)]
    words += [int(value) for value in linked]
    words += [int(value) for value in alpha]
    words += [double_bits(value) for value in alpha_double]
    words += [double_bits(value) for value in residual]
    words += [double_bits(value) for value in clamped]
    assert len(words) == RECORD_WORDS
    return words


# geometry

def reachable(row, col, distance):
    """Track positions at squared distance d from the object at (row, col)."""
    eta0, phi0 = 4 * col + 2, 4 * row + 2
    found = []
    for deta in range(-COORD_MAX, COORD_MAX + 1):
        rest = distance - deta * deta
        if rest < 0:
            continue
        dphi = int(np.sqrt(rest))
        while dphi * dphi > rest:
            dphi -= 1
        while (dphi + 1) * (dphi + 1) <= rest:
            dphi += 1
        if dphi * dphi != rest:
            continue
        for offset in {dphi, -dphi}:
            if 0 <= eta0 + deta <= COORD_MAX and 0 <= phi0 + offset <= COORD_MAX:
                found.append((eta0 + deta, phi0 + offset))
    return found


def place(rng, case_pass, index, obj, distance, pt, **fields):
    row, col = int(case_pass.objects[obj, 1]), int(case_pass.objects[obj, 2])
    spots = reachable(row, col, distance)
    if not spots:
        raise ValueError(f"distance {distance} cannot be reached from ({row}, {col})")
    eta, phi = spots[rng.integers(len(spots))]
    case_pass.set_track(index, pt, eta, phi, **fields)


def random_energy(rng, index):
    limit = J_MAX if index < EG_FIRST else G_MAX
    return int(rng.choice([rng.integers(0, limit + 1), rng.integers(0, 101), rng.integers(0, 40001)]))


def random_objects(rng, case_pass, valid_share):
    for i in range(NUM_OBJECTS):
        case_pass.set_object(i, int(rng.integers(0, GRID_MAX + 1)), int(rng.integers(0, GRID_MAX + 1)),
                             random_energy(rng, i), int(rng.random() < valid_share))


def random_spacing(rng):
    return PASS_SPACING if rng.random() < 0.6 else int(rng.integers(PASS_SPACING + 1, 4 * PASS_SPACING + 1))


# cases

def case_zero(rng):
    passes = []
    for count in range(24):
        case_pass = Pass(random_spacing(rng))
        random_objects(rng, case_pass, 1.0)
        settings = case_pass.settings
        case_pass.vertex_z = int(rng.integers(-100, 101))
        kind = count % 6
        if kind == 5:
            # a pass that found no track frame
            case_pass.vertex_valid = 0
            passes.append(case_pass)
            continue
        settings.update(rmin2=2, r0_2=300)
        if kind == 0:
            # an empty window
            settings.update(rmin2=200, r0_2=100)
        elif kind == 1:
            # ΔR² = 0 with RMIN2 = 0
            settings.update(rmin2=0, r0_2=0)
        elif kind == 2:
            # pile-up only
            settings.update(dz_max=3)
        elif kind == 3:
            # fakes only, with no window to link in
            settings.update(r_em2=0, r_had2=0, track_pt_max=0)
        elif kind == 4:
            # tracks that are not used
            settings.update(quality_min=7)
        for j in range(NUM_TRACKS):
            obj = int(rng.integers(NUM_OBJECTS))
            pt = int(rng.integers(1, PT_MAX + 1))
            if kind == 0:
                place(rng, case_pass, j, obj, int(rng.choice([1, 2, 4, 100, 144])), pt)
            elif kind == 1:
                place(rng, case_pass, j, obj, 0, pt)
            elif kind == 2:
                place(rng, case_pass, j, obj, 4, pt, z0=case_pass.vertex_z + int(rng.choice([-4, 4, 50])))
            elif kind == 3:
                place(rng, case_pass, j, obj, 5, pt)
            else:
                place(rng, case_pass, j, obj, 5, pt, quality=int(rng.integers(0, 7)), valid=int(rng.random() < 0.5))
        passes.append(case_pass)
    return passes


def case_smallest(rng):
    passes = []
    plan = [(1, 7688), (1, 250), (1, 256), (1, 128), (1, 245), (2, 4000), (3, 7442), (1, 1), (1, 2),
            (2, 128), (1, 500), (4, 7688)]
    for count, (pt, distance) in enumerate(plan):
        case_pass = Pass(random_spacing(rng))
        case_pass.settings.update(r_em2=0, r_had2=0, rmin2=1, r0_2=DR2_FIELD_MAX)
        obj = count % NUM_OBJECTS
        row = col = GRID_MAX if distance > 7442 else int(rng.choice([0, GRID_MAX]))
        case_pass.set_object(obj, row, col, random_energy(rng, obj))
        if not reachable(row, col, distance):
            row = col = GRID_MAX
            case_pass.set_object(obj, row, col, random_energy(rng, obj))
        place(rng, case_pass, 0, obj, distance, pt)
        passes.append(case_pass)
    return passes


def case_full_scale(rng):
    passes = []
    for count in range(8):
        case_pass = Pass(random_spacing(rng))
        obj = int(rng.integers(NUM_OBJECTS))
        row, col = int(rng.integers(0, GRID_MAX + 1)), int(rng.integers(0, GRID_MAX + 1))
        case_pass.set_object(obj, row, col, random_energy(rng, obj))
        case_pass.settings.update(rmin2=count % 2, r0_2=1 if count < 4 else int(rng.integers(1, DR2_FIELD_MAX + 1)))
        for j in range(NUM_TRACKS):
            pt = 1023 if count == 0 else int(rng.choice([1023, 1024, PT_MAX, rng.integers(1023, PT_MAX + 1)]))
            place(rng, case_pass, j, obj, 1, pt)
        passes.append(case_pass)
    # the largest linked sum
    case_pass = Pass()
    case_pass.set_object(3, 7, 7, J_MAX)
    for j in range(NUM_TRACKS):
        place(rng, case_pass, j, 3, int(rng.choice([0, 1, 2, 4, 8, 16, 64])), PT_MAX)
    passes.append(case_pass)
    return passes


def case_terms(rng):
    """One track a pass and one term an object, until every reachable distance has been met."""
    coords = np.arange(COORD_MAX + 1)
    eta_track = np.repeat(coords, COORD_MAX + 1)
    phi_track = np.tile(coords, COORD_MAX + 1)
    rows = np.repeat(np.arange(GRID_MAX + 1), GRID_MAX + 1)
    cols = np.tile(np.arange(GRID_MAX + 1), GRID_MAX + 1)
    table = (eta_track[:, None] - (4 * cols + 2)[None, :]) ** 2 + (phi_track[:, None] - (4 * rows + 2)[None, :]) ** 2
    missing = set(np.unique(table).tolist()) - {0}
    levels = [1, 2, 3, 7, 31, 100, 1023]
    passes = []
    while missing:
        # the best of a sample of track positions, by the distances still missing that it reaches
        best = None
        for position in rng.choice(len(eta_track), size=256, replace=False):
            reached = missing.intersection(table[position].tolist())
            if best is None or len(reached) > len(best[1]):
                best = (int(position), reached)
        position, reached = best
        targets = sorted(reached, key=lambda value: rng.random())[:NUM_OBJECTS]
        chosen = []
        for distance in targets:
            places = np.nonzero(table[position] == distance)[0]
            chosen.append(int(rng.choice(places)))
        while len(chosen) < NUM_OBJECTS:
            extra = int(rng.integers(len(rows)))
            if table[position, extra] > 0 and extra not in chosen:
                chosen.append(extra)
        count = len(passes)
        case_pass = Pass(PASS_SPACING if count % 4 else random_spacing(rng))
        case_pass.settings.update(r_em2=0, r_had2=0, rmin2=1, r0_2=DR2_FIELD_MAX)
        for i, place_index in enumerate(chosen):
            case_pass.set_object(i, int(rows[place_index]), int(cols[place_index]), random_energy(rng, i))
            missing.discard(int(table[position, place_index]))
        pt = levels[count % len(levels)] if count % 5 else int(rng.integers(0, PT_MAX + 1))
        case_pass.set_track(0, pt, int(eta_track[position]), int(phi_track[position]))
        passes.append(case_pass)
    return passes


def case_random(rng):
    passes = []
    for _ in range(200):
        case_pass = Pass(random_spacing(rng))
        settings = case_pass.settings
        settings.update(
            puppi_en=int(rng.integers(2)), out_lane_id=int(rng.integers(16)),
            dz_max=int(rng.choice([rng.integers(0, 65), rng.integers(0, 1024)])),
            quality_min=int(rng.integers(0, 3)),
            r_em2=int(rng.integers(0, 41)), r_had2=int(rng.integers(0, 301)),
            r0_2=int(rng.choice([rng.integers(0, 601), rng.integers(0, DR2_FIELD_MAX + 1)])),
            rmin2=int(rng.integers(0, 5)),
            track_pt_max=int(rng.choice([PT_MAX, rng.integers(0, 3001)])),
            ele_tol_shift=int(rng.integers(0, 32)),
            photon_pt_min=int(rng.integers(0, 1 << 21)), neutral_pt_min=int(rng.integers(0, 1 << 21)),
            out_pt_min=int(rng.integers(0, 1 << 21)), alpha_zero_photon=int(rng.integers(256)),
            slope_photon=int(rng.integers(256)), alpha_zero_neutral=int(rng.integers(256)),
            slope_neutral=int(rng.integers(256)))
        case_pass.vertex_valid = int(rng.random() < 0.85)
        case_pass.vertex_z = int(rng.integers(Z_MIN, Z_MAX + 1))
        random_objects(rng, case_pass, rng.uniform(0.3, 1.0))
        valid = np.nonzero(case_pass.objects[:, 0])[0]
        for j in range(NUM_TRACKS):
            pt = int(rng.choice([rng.integers(0, 21), rng.integers(0, PT_MAX + 1), rng.integers(1000, 1051),
                                 rng.integers(0, 3001), rng.integers(0, 3001)]))
            if len(valid) and rng.random() < 0.8:
                obj = int(rng.choice(valid))
                eta = int(np.clip(4 * case_pass.objects[obj, 2] + 2 + rng.integers(-14, 15), 0, COORD_MAX))
                phi = int(np.clip(4 * case_pass.objects[obj, 1] + 2 + rng.integers(-14, 15), 0, COORD_MAX))
            else:
                eta, phi = int(rng.integers(0, COORD_MAX + 1)), int(rng.integers(0, COORD_MAX + 1))
            z0 = int(np.clip(case_pass.vertex_z + rng.integers(-80, 81), Z_MIN, Z_MAX))
            case_pass.set_track(j, pt, eta, phi, z0=z0, quality=int(rng.integers(0, 8)),
                                charge=int(rng.integers(2)), valid=int(rng.random() < 0.92))
        passes.append(case_pass)
    return passes


def equal_pass(rng, spacing, pt, distance, settings):
    """16 PV tracks of one pT, all at one squared distance from a single valid object."""
    case_pass = Pass(spacing)
    case_pass.settings.update(settings)
    case_pass.vertex_z = int(rng.integers(-100, 101))
    obj = int(rng.integers(NUM_OBJECTS))
    while True:
        row, col = int(rng.integers(0, GRID_MAX + 1)), int(rng.integers(0, GRID_MAX + 1))
        if reachable(row, col, distance):
            break
    case_pass.set_object(obj, row, col, random_energy(rng, obj))
    for j in range(NUM_TRACKS):
        place(rng, case_pass, j, obj, distance, pt)
    return case_pass


def case_equal_terms(rng):
    """Sums of 16 equal small terms, where truncating each term to 2^-8 broke the accuracy rule."""
    plan = [(6, 137, {}), (10, 274, {"r0_2": 274}), (10, 274, {"r0_2": 300}),
            (10, 274, {"r0_2": DR2_FIELD_MAX}), (31, 2448, {"r0_2": 2448})]
    passes = []
    for pt, distance, settings in plan:
        for _ in range(4):
            passes.append(equal_pass(rng, random_spacing(rng), pt, distance, settings))
    return passes


SWEEP_PT_MAX = 64


def sweep_plan(rng):
    """Track positions, each with 16 towers, that together meet every reachable squared distance."""
    coords = np.arange(COORD_MAX + 1)
    eta_track = np.repeat(coords, COORD_MAX + 1)
    phi_track = np.tile(coords, COORD_MAX + 1)
    rows = np.repeat(np.arange(GRID_MAX + 1), GRID_MAX + 1)
    cols = np.tile(np.arange(GRID_MAX + 1), GRID_MAX + 1)
    table = (eta_track[:, None] - (4 * cols + 2)[None, :]) ** 2 + (phi_track[:, None] - (4 * rows + 2)[None, :]) ** 2
    reach = np.zeros((len(eta_track), DR2_LIMIT + 1), dtype=bool)
    reach[np.arange(len(eta_track))[:, None], table] = True
    reach[:, 0] = False
    missing = reach.any(axis=0)
    plan = []
    while missing.any():
        wanted = np.nonzero(missing)[0]
        score = np.minimum(reach[:, wanted].sum(axis=1), NUM_OBJECTS)
        position = int(rng.choice(np.nonzero(score == score.max())[0]))
        targets = [int(value) for value in wanted[reach[position, wanted]]]
        targets = [targets[k] for k in rng.permutation(len(targets))[:NUM_OBJECTS]]
        towers = [int(rng.choice(np.nonzero(table[position] == distance)[0])) for distance in targets]
        while len(towers) < NUM_OBJECTS:
            tower = int(rng.integers(len(rows)))
            if table[position, tower] > 0:
                towers.append(tower)
        missing[targets] = False
        plan.append((int(eta_track[position]), int(phi_track[position]),
                     [(int(rows[tower]), int(cols[tower])) for tower in towers]))
    return plan


def check_equal_sums():
    """Every sum of 1 to 16 equal terms, p = 1 to 1023 and d = 1 to 7,688, meets the accuracy rule."""
    distance = np.arange(1, DR2_LIMIT + 1)
    exponent = np.array([int(value).bit_length() - 1 for value in distance])
    inverse = INVERSE[((distance << 7) >> exponent) - 128]
    p = np.arange(1, ALPHA_PT_MAX + 1, dtype=np.int64)[:, None]
    term = (p * p * inverse[None, :] << GUARD_BITS) >> exponent[None, :]
    exact = (p * p * 256.0) / distance[None, :]
    for count in range(1, NUM_TRACKS + 1):
        alpha = (count * term) >> GUARD_BITS
        if np.any(np.abs(alpha - count * exact) > alpha_bound(count * exact)):
            raise AssertionError(f"a sum of {count} equal terms is outside the accuracy rule")


def case_equal_sweep(rng):
    """16 equal terms for every pT from 1 to 64 and every reachable squared distance."""
    check_equal_sums()
    plan = sweep_plan(rng)
    passes = []
    for pt in range(1, SWEEP_PT_MAX + 1):
        for eta, phi, towers in plan:
            case_pass = Pass()
            case_pass.settings.update(rmin2=1, r0_2=DR2_LIMIT if len(passes) % 2 else DR2_FIELD_MAX)
            case_pass.vertex_z = int(rng.integers(-100, 101))
            for obj, k in enumerate(rng.permutation(NUM_OBJECTS)):
                row, col = towers[k]
                case_pass.set_object(obj, row, col, random_energy(rng, obj))
            for j in range(NUM_TRACKS):
                case_pass.set_track(j, pt, eta, phi)
            passes.append(case_pass)
    return passes


CASES = {
    "zero": (101, case_zero),
    "smallest": (102, case_smallest),
    "full_scale": (103, case_full_scale),
    "terms": (104, case_terms),
    "random": (105, case_random),
    "equal_terms": (106, case_equal_terms),
    "equal_sweep": (107, case_equal_sweep),
}


def write_case(name, out_dir):
    seed, build = CASES[name]
    passes = build(np.random.default_rng(seed))
    prefix = os.path.join(out_dir, f"pf_alpha_{name}")
    with open(prefix + ".passes.hex", "w") as pass_file:
        for case_pass in passes:
            pass_file.write("".join(f"{word:016x}\n" for word in record(case_pass)))
    # the meta file is written last, so make can use it as the target
    with open(prefix + ".meta.hex", "w") as meta_file:
        meta_file.write(f"{VECTOR_MAGIC:016x}\n{len(passes):016x}\n{RECORD_WORDS:016x}\n")


def main():
    parser = argparse.ArgumentParser(description="write the pass core's alpha vectors")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--case", action="append", choices=sorted(CASES), help="case name (default: every case)")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.case or sorted(CASES):
        write_case(name, args.out)


if __name__ == "__main__":
    main()
