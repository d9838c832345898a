#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

import wv_numerics as wn

SEED = 20
GRID = 16
CORE_FIRST = 3
CORE_LAST = 12
LIST_LENGTH = 8

NUM_TREES = 16
TREE_DEPTH = 4
NUM_FEATURES = 8
LEAF_MIN = -(1 << 11)
LEAF_MAX = (1 << 11) - 1
BIAS_MIN = -(1 << 15)
BIAS_MAX = (1 << 15) - 1
SHIFT_MAX = 15
FOREST_MAGIC = 0x57424654
FRAMES_MAGIC = 0x57424656

# trigger processor settings that the chained bench programs
TP_JET_THR = 32
TP_EG_THR = 16
TP_EM_CUT = 0
TP_ISO_THR = 32
TP_HT_THR = 32

# showers
SHOWERS_PER_TICK = 4
SHOWER_SPACING = 5
ENERGY_LOW = 40.0
ENERGY_OCTAVES = 7.0
MATCH_DISTANCE = 2

LEARNING_RATE = 0.3
L2 = 1.0
MIN_HESSIAN = 2.0
TRAIN_TICKS = 3000
CHECK_TICKS = 1500
CHECK_FRAMES = 32

KIND_EG = 1
KIND_HADRONIC = 0
CLASS_NAMES = ("jet", "e/gamma")


def place_showers(rng):
    """Shower centres in the core, one at a time among the places at least SHOWER_SPACING from the others."""
    span = np.arange(CORE_FIRST, CORE_LAST + 1)
    grid = np.stack(np.meshgrid(span, span, indexing="ij"), axis=-1).reshape(-1, 2)
    for _ in range(100):
        places = []
        for _ in range(SHOWERS_PER_TICK):
            free = [place for place in grid.tolist()
                    if all(max(abs(place[0] - row), abs(place[1] - col)) >= SHOWER_SPACING for row, col in places)]
            if not free:
                break
            places.append(free[rng.integers(0, len(free))])
        if len(places) == SHOWERS_PER_TICK:
            return np.array(places)
    raise AssertionError("no shower placement found")


def add_shower(rng, energy_map, fem_energy, row, col, kind):
    """Adds the true E and F of one shower to the maps."""
    total = ENERGY_LOW * 2.0 ** (ENERGY_OCTAVES * rng.random())
    share = np.zeros((5, 5))
    fem = np.zeros((5, 5))
    # compact and almost all electromagnetic
    if kind == KIND_EG:
        core = 0.70 + 0.25 * rng.random()
        ring = rng.random((3, 3))
        ring[1, 1] = 0.0
        share[1:4, 1:4] = (1.0 - core) * ring / ring.sum()
        share[2, 2] = core
        fem[1:4, 1:4] = 0.5 + 0.5 * rng.random((3, 3))
        fem[2, 2] = 0.85 + 0.15 * rng.random()
    # wide, with a fluctuating electromagnetic part
    else:
        width = 0.7 + 0.8 * rng.random()
        offsets = np.arange(-2, 3)
        distance = offsets[:, None] ** 2 + offsets[None, :] ** 2
        share = np.exp(-distance / (2.0 * width * width)) * (0.4 + 1.2 * rng.random((5, 5)))
        share /= share.sum()
        level = 0.05 + 0.55 * rng.random()
        fem = np.clip(level + 0.3 * (rng.random((5, 5)) - 0.5), 0.0, 1.0)
        # a leading neutral pion puts an electromagnetic core in the centre
        if rng.random() < 0.3:
            share[2, 2] += 1.0 + rng.random()
            fem[2, 2] = 0.8 + 0.2 * rng.random()
        share /= share.sum()
    energy_map[row - 2:row + 3, col - 2:col + 3] += total * share
    fem_energy[row - 2:row + 3, col - 2:col + 3] += total * share * fem


def draw_coefficients(rng):
    h_s, h_c = wn.draw_responses(rng, GRID * GRID)
    exact = wn.exact_coefficients(h_s, h_c)
    coef = {key: wn.program_coefficient(value) for key, value in zip(("a_s", "a_c", "b_s", "b_c"), exact)}
    coef["ped_s"] = rng.integers(0, wn.PED_MAX + 1, GRID * GRID)
    coef["ped_c"] = rng.integers(0, wn.PED_MAX + 1, GRID * GRID)
    return h_s, h_c, coef


def make_ticks(rng, ticks):
    """Solved towers of every tick, with the place and kind of each shower."""
    h_s, h_c, coef = draw_coefficients(rng)
    e_maps = np.zeros((ticks, GRID, GRID), dtype=np.int64)
    f_maps = np.zeros((ticks, GRID, GRID), dtype=np.int64)
    showers = []
    for tick in range(ticks):
        energy_map = np.zeros((GRID, GRID))
        fem_energy = np.zeros((GRID, GRID))
        places = place_showers(rng)
        kinds = rng.integers(0, 2, SHOWERS_PER_TICK)
        for (row, col), kind in zip(places.tolist(), kinds.tolist()):
            add_shower(rng, energy_map, fem_energy, row, col, kind)
        fem = np.divide(fem_energy, energy_map, out=np.zeros_like(energy_map), where=energy_map > 0)
        s_raw, c_raw, _ = wn.shower_inputs(energy_map.ravel(), fem.ravel(), h_s, h_c, coef["ped_s"], coef["ped_c"])
        e_out, f_out, _ = wn.solve_exact(s_raw, c_raw, coef["a_s"], coef["a_c"], coef["b_s"], coef["b_c"],
                                         coef["ped_s"], coef["ped_c"])
        e_maps[tick] = e_out.reshape(GRID, GRID)
        f_maps[tick] = f_out.reshape(GRID, GRID)
        showers.append([(row, col, kind) for (row, col), kind in zip(places.tolist(), kinds.tolist())])
    return e_maps, f_maps, showers


def window_sums(maps, size):
    """Sums of every window of the given size, indexed by centre, zero where no window fits."""
    half = size // 2
    sums = np.zeros_like(maps)
    sums[:, half:GRID - half, half:GRID - half] = sliding_window_view(maps, (size, size), axis=(1, 2)).sum(axis=(-1, -2))
    return sums


def local_maxima(sums):
    """Core centres above their earlier and at least equal to their later neighbours."""
    core = slice(CORE_FIRST, CORE_LAST + 1)
    value = sums[:, core, core]

    def neighbour(dr, dc):
        return sums[:, CORE_FIRST + dr:CORE_LAST + 1 + dr, CORE_FIRST + dc:CORE_LAST + 1 + dc]

    found = np.ones(value.shape, dtype=bool)
    for dr, dc in ((-1, -1), (-1, 0), (-1, 1), (0, -1)):
        found &= value > neighbour(dr, dc)
    for dr, dc in ((0, 1), (1, -1), (1, 0), (1, 1)):
        found &= value >= neighbour(dr, dc)
    full = np.zeros(sums.shape, dtype=bool)
    full[:, core, core] = found
    return full


def sorted_list(values, chosen):
    """The first LIST_LENGTH chosen centres by value descending, then row, then column."""
    rows, cols = np.nonzero(chosen)
    order = np.lexsort((cols, rows, -values[rows, cols]))[:LIST_LENGTH]
    return rows[order], cols[order]


def trigger_frames(e_maps, f_maps):
    """Candidates and region sums of every tick, as the trigger processor sends them."""
    j = window_sums(e_maps, 5)
    g = window_sums(e_maps, 3)
    f3 = window_sums(f_maps, 3)
    jet_max = local_maxima(j) & (j >= TP_JET_THR)
    eg_max = local_maxima(g) & (g >= TP_EG_THR) & (256 * f3 >= TP_EM_CUT * g)
    core = slice(CORE_FIRST, CORE_LAST + 1)
    region_et = e_maps[:, core, core].sum(axis=(1, 2))
    em_et = f_maps[:, core, core].sum(axis=(1, 2))
    frames = []
    for tick in range(e_maps.shape[0]):
        ht = int(j[tick][jet_max[tick] & (j[tick] >= TP_HT_THR)].sum())
        jet_rows, jet_cols = sorted_list(j[tick], jet_max[tick])
        eg_rows, eg_cols = sorted_list(g[tick], eg_max[tick])
        jets = [{"value": int(j[tick, r, c]), "row": int(r), "col": int(c), "sat": 0}
                for r, c in zip(jet_rows, jet_cols)]
        clusters = [{"value": int(g[tick, r, c]), "f3": int(f3[tick, r, c]), "row": int(r), "col": int(c), "sat": 0,
                     "iso": int(j[tick, r, c] - g[tick, r, c] <= TP_ISO_THR)}
                    for r, c in zip(eg_rows, eg_cols)]
        frames.append({"jets": jets, "clusters": clusters, "region_et": int(region_et[tick]),
                       "em_et": int(em_et[tick]), "ht": ht})
    return frames


def frame_words(frame):
    """The 16 payloads of the frame, with the fields that the classifier reads."""
    words = [0] * 16
    for k, jet in enumerate(frame["jets"]):
        words[k] = jet["value"] | jet["row"] << 21 | jet["col"] << 25 | jet["sat"] << 29 | 1 << 30
    for k, cluster in enumerate(frame["clusters"]):
        words[8 + k] = (cluster["value"] | cluster["f3"] << 20 | cluster["row"] << 40 | cluster["col"] << 44
                        | cluster["sat"] << 48 | cluster["iso"] << 49 | 1 << 50)
    words[0] |= (frame["region_et"] & 0x7FFFFF) << 32
    words[1] |= (frame["em_et"] & 0x7FFFFF) << 32
    words[2] |= (frame["ht"] & 0x3FFFFFF) << 32
    return words


def float_code(x):
    x = int(x)
    if x < 512:
        return x
    lead = x.bit_length() - 1
    return (lead - 7) << 8 | (x >> (lead - 8)) & 0xFF


def em_fraction(g, f3):
    return 0 if g == 0 else min(255, (256 * f3) // g)


def word_features(words):
    """Features of the 16 candidates of one frame, from its payloads alone."""
    region_et = words[0] >> 32 & 0x7FFFFF
    em_et = words[1] >> 32 & 0x7FFFFF
    ht = words[2] >> 32 & 0x3FFFFFF
    features = np.zeros((16, NUM_FEATURES), dtype=np.int64)
    valid = np.zeros(16, dtype=bool)
    for k in range(8):
        word = words[k]
        features[k] = (float_code(word & 0x1FFFFF), word >> 25 & 0xF, word >> 21 & 0xF, word >> 29 & 1, k,
                       float_code(region_et), float_code(em_et), float_code(ht >> 3))
        valid[k] = bool(word >> 30 & 1)
    for k in range(8, 16):
        word = words[k]
        g = word & 0xFFFFF
        f3 = word >> 20 & 0xFFFFF
        features[k] = (float_code(g), float_code(f3), em_fraction(g, f3), word >> 49 & 1, word >> 48 & 1,
                       word >> 44 & 0xF, float_code(region_et), float_code(ht >> 3))
        valid[k] = bool(word >> 50 & 1)
    return features, valid


def nearest_shower(showers, row, col):
    """Index of the shower whose centre is nearest, within MATCH_DISTANCE, or -1."""
    best = -1
    best_distance = MATCH_DISTANCE + 1
    for index, (shower_row, shower_col, _) in enumerate(showers):
        distance = max(abs(shower_row - row), abs(shower_col - col))
        if distance < best_distance:
            best = index
            best_distance = distance
    return best


def candidate_sets(frames, showers):
    """Features, labels and the leading candidate of each shower, for both classes."""
    sets = [{"x": [], "kind": [], "leading": []} for _ in range(2)]
    for tick, frame in enumerate(frames):
        features, valid = word_features(frame_words(frame))
        seen = [set(), set()]
        for slot in range(16):
            if not valid[slot]:
                continue
            cls = 0 if slot < 8 else 1
            item = frame["jets"][slot] if cls == 0 else frame["clusters"][slot - 8]
            index = nearest_shower(showers[tick], item["row"], item["col"])
            if index < 0:
                continue
            data = sets[cls]
            data["x"].append(features[slot])
            data["kind"].append(showers[tick][index][2])
            data["leading"].append(index not in seen[cls])
            seen[cls].add(index)
    for data in sets:
        for key in data:
            data[key] = np.asarray(data[key])
    return sets


def best_split(x, g, h):
    """Feature and threshold of the largest gain, where x >= threshold goes right; (0, 0) keeps all."""
    total_g = g.sum()
    total_h = h.sum()
    parent = total_g * total_g / (total_h + L2)
    best = (0.0, 0, 0)
    for feature in range(x.shape[1]):
        order = np.argsort(x[:, feature], kind="stable")
        values = x[order, feature]
        left_g = np.cumsum(g[order])[:-1]
        left_h = np.cumsum(h[order])[:-1]
        right_g = total_g - left_g
        right_h = total_h - left_h
        usable = (values[1:] != values[:-1]) & (left_h >= MIN_HESSIAN) & (right_h >= MIN_HESSIAN)
        if not usable.any():
            continue
        gain = left_g ** 2 / (left_h + L2) + right_g ** 2 / (right_h + L2) - parent
        gain = np.where(usable, gain, -np.inf)
        position = int(np.argmax(gain))
        if gain[position] > best[0]:
            best = (float(gain[position]), feature, int(values[position + 1]))
    return best[1], best[2]


def walk(nodes, x):
    """Leaf index of every row of x in one tree."""
    index = np.zeros(len(x), dtype=np.int64)
    for level in range(TREE_DEPTH):
        node = (1 << level) - 1 + index
        feature = nodes[node, 0]
        threshold = nodes[node, 1]
        index = 2 * index + (x[np.arange(len(x)), feature] >= threshold)
    return index


def train_forest(x, y):
    """Newton boosting of logistic loss with complete trees; leaves in logit units."""
    rate = y.mean()
    bias = float(np.log(rate / (1.0 - rate)))
    score = np.full(len(y), bias)
    forest = []
    for _ in range(NUM_TREES):
        p = 1.0 / (1.0 + np.exp(-score))
        g = p - y
        h = p * (1.0 - p)
        nodes = np.zeros(((1 << TREE_DEPTH) - 1, 2), dtype=np.int64)
        index = np.zeros(len(y), dtype=np.int64)
        for level in range(TREE_DEPTH):
            for i in range(1 << level):
                mask = index == i
                nodes[(1 << level) - 1 + i] = best_split(x[mask], g[mask], h[mask]) if mask.any() else (0, 0)
            node = (1 << level) - 1 + index
            index = 2 * index + (x[np.arange(len(x)), nodes[node, 0]] >= nodes[node, 1])
        leaves = np.zeros(1 << TREE_DEPTH)
        for leaf in range(1 << TREE_DEPTH):
            mask = index == leaf
            leaves[leaf] = -LEARNING_RATE * g[mask].sum() / (h[mask].sum() + L2)
        score += leaves[index]
        forest.append((nodes, leaves))
    return bias, forest


def quantize(bias, forest):
    """Integer leaves and bias on one scale that keeps every leaf inside 12 bits."""
    largest = max(np.abs(leaves).max() for _, leaves in forest)
    scale = min(256.0, LEAF_MAX / largest)
    leaves = [np.clip(np.rint(values * scale), LEAF_MIN, LEAF_MAX).astype(np.int64) for _, values in forest]
    nodes = [tree_nodes for tree_nodes, _ in forest]
    return int(np.clip(round(bias * scale), BIAS_MIN, BIAS_MAX)), nodes, leaves, scale


def integer_scores(model, x):
    bias, nodes, leaves = model["bias"], model["nodes"], model["leaves"]
    score = np.full(len(x), bias, dtype=np.int64)
    for tree_nodes, tree_leaves in zip(nodes, leaves):
        score += tree_leaves[walk(tree_nodes, x)]
    return score


def pick_threshold(score, y):
    """Pass threshold with the largest signal efficiency less background pass fraction."""
    best = (-1.0, 0)
    for threshold in np.unique(score):
        passed = score >= threshold
        separation = passed[y == 1].mean() - passed[y == 0].mean()
        if separation > best[0]:
            best = (separation, int(threshold))
    return best[1]


def pick_shift(score):
    largest = int(np.abs(score).max())
    for shift in range(SHIFT_MAX + 1):
        if largest >> shift <= 127:
            return shift
    return SHIFT_MAX


def result_field(model, score):
    passed = int(score >= model["threshold"])
    shifted = max(-128, min(127, score >> model["shift"]))
    return passed << 8 | shifted & 0xFF


def train_class(cls, train, check):
    """Forest of one class; the jet forest passes hadronic showers, the e/gamma forest e/gamma showers.
    Threshold and shift come from the training set, the pass fractions from the check set."""
    signal = KIND_HADRONIC if cls == 0 else KIND_EG
    y = (train["kind"] == signal).astype(np.float64)
    bias, forest = train_forest(train["x"].astype(np.float64), y)
    model = {}
    model["bias"], model["nodes"], model["leaves"], model["scale"] = quantize(bias, forest)
    score = integer_scores(model, train["x"])
    model["threshold"] = pick_threshold(score, y.astype(np.int64))
    model["shift"] = pick_shift(score)
    passed = integer_scores(model, check["x"]) >= model["threshold"]
    leading = check["leading"]
    model["pass_eg"] = passed[leading & (check["kind"] == KIND_EG)].mean()
    model["pass_hadronic"] = passed[leading & (check["kind"] == KIND_HADRONIC)].mean()
    model["candidates"] = len(y)
    return model


def hex_word(value, bits):
    return f"{value & ((1 << bits) - 1):0{(bits + 3) // 4}x}"


def write_forest(path, models):
    lines = [f"// generated by dv/model/wv_bdt_train.py with seed {SEED} (make forest), do not edit",
             "// magic, trees, depth",
             hex_word(FOREST_MAGIC, 32), hex_word(NUM_TREES, 8), hex_word(TREE_DEPTH, 8),
             "// trigger processor JET_THR, EG_THR, EM_CUT, ISO_THR, HT_THR",
             *(hex_word(value, 32) for value in (TP_JET_THR, TP_EG_THR, TP_EM_CUT, TP_ISO_THR, TP_HT_THR))]
    for cls, model in enumerate(models):
        learns = "hadronic against e/gamma showers" if cls == 0 else "e/gamma against hadronic showers"
        lines.append(f"// class {cls} ({CLASS_NAMES[cls]}) learns {learns}: bias, pass threshold, shift")
        lines.append(f"// on the check set it passes {model['pass_eg']:.3f} of e/gamma showers and "
                     f"{model['pass_hadronic']:.3f} of hadronic showers")
        lines += [hex_word(model["bias"], 16), hex_word(model["threshold"], 18), hex_word(model["shift"], 4)]
        for tree in range(NUM_TREES):
            lines.append(f"// class {cls} tree {tree}: nodes then leaves")
            lines += [hex_word(int(feature) << 12 | int(threshold), 15) for feature, threshold in model["nodes"][tree]]
            lines += [hex_word(int(leaf), 12) for leaf in model["leaves"][tree]]
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def write_frames(path, models, frames):
    """Payloads of some check frames and the result fields of their 16 candidates."""
    lines = [f"// generated by dv/model/wv_bdt_train.py with seed {SEED} (make forest), do not edit",
             "// magic, frames, then per frame 16 payloads and 16 results",
             hex_word(FRAMES_MAGIC, 32), hex_word(len(frames), 8)]
    for frame in frames:
        words = frame_words(frame)
        features, valid = word_features(words)
        results = []
        for slot in range(16):
            model = models[0 if slot < 8 else 1]
            score = int(integer_scores(model, features[slot:slot + 1])[0])
            results.append(result_field(model, score) if valid[slot] else 0)
        lines += [hex_word(word, 60) for word in words]
        lines += [hex_word(result, 9) for result in results]
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="train the classifier forests on synthetic showers")
    parser.add_argument("--out", required=True, help="case folder")
    args = parser.parse_args()

    rng = np.random.default_rng(SEED)
    train_frames_data = make_ticks(rng, TRAIN_TICKS)
    check_frames_data = make_ticks(rng, CHECK_TICKS)
    train_frames = trigger_frames(*train_frames_data[:2])
    check_frames = trigger_frames(*check_frames_data[:2])
    train_sets = candidate_sets(train_frames, train_frames_data[2])
    check_sets = candidate_sets(check_frames, check_frames_data[2])
    models = [train_class(cls, train_sets[cls], check_sets[cls]) for cls in range(2)]
    for cls, model in enumerate(models):
        print(f"{CLASS_NAMES[cls]} forest: {model['candidates']} candidates, scale {model['scale']:.1f}, "
              f"bias {model['bias']}, threshold {model['threshold']}, shift {model['shift']}, "
              f"passes {model['pass_eg']:.3f} of e/gamma and {model['pass_hadronic']:.3f} of hadronic showers")

    os.makedirs(args.out, exist_ok=True)
    write_forest(os.path.join(args.out, "wv_bdt_forest.hex"), models)
    write_frames(os.path.join(args.out, "wv_bdt_forest_frames.hex"), models, check_frames[:CHECK_FRAMES])
    return 0


if __name__ == "__main__":
    sys.exit(main())
