#!/usr/bin/env python3
# ============================================================================
# train_model.py : boosted-tree training on generated pulses
# ============================================================================
"""Train a depth-6 boosted-tree model on generated pulses in float64.

Pulses come from the C pulse generator (pg_dump) and their features from the
reference model's own front end (cm_feature_dump), so that the training
features are bit-exact block features. Node thresholds, ratio thresholds,
leaves, the base score and the score threshold are real numbers, written as
JSON. quantize_model.py turns that model into the block's APB writes.

With --classes 1 (the default) the model is a one-score logistic model of
neutron against gamma on lone pulses. With --classes 2 or 3 it is a softmax
model of R = T / n rounds, whose tree r n + k is the tree of round r for
model class k. The model classes are neutron, gamma and, for n = 3, pile-up,
labelled from the generator's own pulse list. A record is pile-up when
another generated pulse starts from 80 samples before its own pulse to 56
samples after it, where the reset long gate ends, and it is left out when the
other pulse starts later than that but within 80 samples. Records that the
saturated or derivative pile-up rule decides are left out too, because the
model never decides them. The base scores are the
log class priors less their mean, and the score threshold of the margin is 0,
so model class 0 wins exactly when its float score is the highest.

A threshold node goes right when f_i >= t. A ratio node goes right when
f_i >= r f_j, which is f_i / f_j >= r for a positive f_j. That product form is
the one the block evaluates (f_i 2^k against f_j c), so for a negative f_j the
node goes right when f_i / f_j <= r, and for f_j = 0 when f_i >= 0. Training
and the float evaluation both use it. Ratio thresholds are kept in the range
0 to 4095 that an unsigned 12-bit c and a shift k of 0 to 15 can reach.
"""

import argparse
import json
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
FEATURE_MIN = -(1 << 20)
FEATURE_MAX = (1 << 20) - 1
RATIO_PAIRS = ((2, 1), (3, 1), (0, 1))
RATIO_MAX = 4095.0
DEPTH = 6


# ============================================================================
# Data
# ============================================================================
def model_sources():
    """C sources of the reference model, from its file list."""
    words = []
    for line in (ROOT / "dv/model/model.f").read_text().splitlines():
        words += line.split("//", 1)[0].split()
    return [str(ROOT / word) for word in words]


def build_tools(work):
    work.mkdir(parents=True, exist_ok=True)
    flags = ["gcc", "-std=c99", "-O2", "-Wall"]
    subprocess.run(flags + ["-o", str(work / "pg_dump"), str(ROOT / "dv/gen/pg_dump.c"),
                            str(ROOT / "dv/gen/cm_pulsegen.c"),
                            str(ROOT / "dv/gen/cm_pulsegen_compton.c"), "-lm"], check=True)
    subprocess.run(flags + ["-o", str(work / "cm_feature_dump"),
                            str(ROOT / "dv/model/cm_feature_dump.c"),
                            *model_sources(),
                            str(ROOT / "dv/model/cm_feature_vectors.c"),
                            str(ROOT / "dv/gen/cm_pulsegen.c"),
                            str(ROOT / "dv/gen/cm_pulsegen_compton.c"), "-lm"], check=True)


def pulses(work, name, seed, samples, rate, apb=None):
    """Records (channel class score f0..f7 time_base fraction) and labels."""
    prefix = work / name
    subprocess.run([str(work / "pg_dump"), "--seed", str(seed), "--samples", str(samples),
                    "--out", str(prefix), f"rate_cps={rate}"], check=True)
    command = [str(work / "cm_feature_dump"), str(prefix) + ".bin"]
    if apb:
        command += ["--apb", str(apb)]
    with open(str(prefix) + ".rec", "w") as out:
        subprocess.run(command, check=True, stdout=out)
    records = np.loadtxt(str(prefix) + ".rec", dtype=np.int64, ndmin=2)
    labels = np.loadtxt(str(prefix) + ".labels", ndmin=2)
    return records, labels


def match(records, labels, isolation):
    """Features and labels of clean records with exactly one pulse nearby."""
    starts = labels[:, 0]
    # Sample m arrives at edge 2m + 1, and the crossing is time base + 2q/16
    crossing = (records[:, 11] + records[:, 12] / 8.0 - 1.0) / 2.0
    keep, label = [], []
    for index, time in enumerate(crossing):
        low = np.searchsorted(starts, time - isolation)
        high = np.searchsorted(starts, time + isolation)
        if high - low != 1:
            continue
        if not -1.0 <= time - starts[low] <= 2.0:
            continue
        if records[index, 10] & 3:
            continue
        keep.append(index)
        label.append(int(labels[low, 2]))
    return records[keep, 3:11], np.array(label, dtype=np.float64)


def match_classes(records, labels, isolation, gate, classes):
    """Features and model classes (0 neutron, 1 gamma, 2 pile-up) of records
    that no flag decides."""
    starts = labels[:, 0]
    crossing = (records[:, 11] + records[:, 12] / 8.0 - 1.0) / 2.0
    keep, label = [], []
    for index, time in enumerate(crossing):
        if records[index, 10] & 3:
            continue
        low = np.searchsorted(starts, time - isolation)
        high = np.searchsorted(starts, time + isolation)
        own = [pulse for pulse in range(low, high) if -1.0 <= time - starts[pulse] <= 2.0]
        if not own:
            continue
        others = [starts[pulse] - starts[own[0]] for pulse in range(low, high) if pulse != own[0]]
        if not others:
            keep.append(index)
            label.append(0 if labels[own[0], 2] else 1)
        elif classes > 2 and min(others) <= gate:
            keep.append(index)
            label.append(2)
    return records[keep, 3:11], np.array(label, dtype=np.int64)


# ============================================================================
# Trees
# ============================================================================
def always_right_node():
    # Threshold -2^20 on feature 0 is always taken right
    return {"type": "threshold", "feature": 0, "threshold": FEATURE_MIN}


def branch(node, features):
    if node["type"] == "ratio":
        return features[:, node["i"]] >= node["ratio"] * features[:, node["j"]]
    return features[:, node["feature"]] >= node["threshold"]


def gain_of(g_right, h_right, g_total, h_total, lam, min_hess):
    g_left, h_left = g_total - g_right, h_total - h_right
    gain = g_left ** 2 / (h_left + lam) + g_right ** 2 / (h_right + lam) - g_total ** 2 / (h_total + lam)
    gain[(h_left < min_hess) | (h_right < min_hess)] = -np.inf
    return gain


def best_split(features, grad, hess, allow_ratio, lam, min_hess):
    best, best_gain = always_right_node(), 1e-9
    if len(grad) < 2:
        return best
    g_total, h_total = grad.sum(), hess.sum()

    # Threshold nodes on the seven numeric features
    for feature in range(7):
        column = features[:, feature]
        order = np.argsort(column, kind="stable")
        sorted_column = column[order]
        g_cum = np.concatenate(([0.0], np.cumsum(grad[order])))
        h_cum = np.concatenate(([0.0], np.cumsum(hess[order])))
        candidates = np.unique(np.percentile(column, np.linspace(2, 98, 40)))
        candidates = candidates[candidates > sorted_column[0]]
        if len(candidates) == 0:
            continue
        cut = np.searchsorted(sorted_column, candidates, side="left")
        gain = gain_of(g_total - g_cum[cut], h_total - h_cum[cut], g_total, h_total, lam, min_hess)
        pick = int(np.argmax(gain))
        if gain[pick] > best_gain:
            best_gain = gain[pick]
            best = {"type": "threshold", "feature": feature, "threshold": float(candidates[pick])}

    # Ratio nodes, tail or short against long, at the upper levels only
    if allow_ratio:
        for i, j in RATIO_PAIRS:
            positive = features[:, j] > 0
            if positive.sum() < 2:
                continue
            ratio = features[positive, i] / features[positive, j]
            candidates = np.unique(np.clip(np.percentile(ratio, np.linspace(2, 98, 40)), 0.0, RATIO_MAX))
            goes_right = features[:, i][None, :] >= candidates[:, None] * features[:, j][None, :]
            gain = gain_of(goes_right @ grad, goes_right @ hess, g_total, h_total, lam, min_hess)
            pick = int(np.argmax(gain))
            if gain[pick] > best_gain:
                best_gain = gain[pick]
                best = {"type": "ratio", "i": i, "j": j, "ratio": float(candidates[pick])}
    return best


def grow(features, grad, hess, rate, lam, min_hess):
    """One tree fitted to the gradients, and the leaf index of every sample."""
    path = np.zeros(len(grad), dtype=np.int64)
    nodes = []
    for level in range(DEPTH):
        following = np.zeros_like(path)
        for index in range(1 << level):
            member = path == index
            node = best_split(features[member], grad[member], hess[member], level < 3, lam, min_hess)
            nodes.append(node)
            following[member] = 2 * index + branch(node, features[member])
        path = following
    leaves = np.zeros(1 << DEPTH)
    for leaf in range(1 << DEPTH):
        member = path == leaf
        if member.any():
            leaves[leaf] = -rate * grad[member].sum() / (hess[member].sum() + lam)
    return {"nodes": nodes, "leaves": leaves}, path


def fit(features, labels, trees, rate, lam, min_hess):
    prior = labels.mean()
    base = float(np.log(prior / (1.0 - prior)))
    score = np.full(len(labels), base)
    model = []
    for tree in range(trees):
        prob = 1.0 / (1.0 + np.exp(-score))
        grad, hess = prob - labels, prob * (1.0 - prob)
        content, path = grow(features, grad, hess, rate, lam, min_hess)
        score += content["leaves"][path]
        model.append(content)
        loss = np.mean(np.logaddexp(0.0, -score * (2 * labels - 1)))
        print(f"tree {tree:2d} logloss {loss:.4f}", file=sys.stderr)
    return base, model


def softmax(score):
    shifted = np.exp(score - score.max(axis=1, keepdims=True))
    return shifted / shifted.sum(axis=1, keepdims=True)


def fit_softmax(features, labels, classes, rounds, rate, lam, min_hess):
    """Round-major softmax boosting: every round fits one tree per class to the
    probabilities of the round before."""
    prior = np.bincount(labels, minlength=classes) / len(labels)
    base = np.log(np.maximum(prior, 1e-6))
    base -= base.mean()
    truth = np.eye(classes)[labels]
    score = np.tile(base, (len(labels), 1))
    model = []
    for round_index in range(rounds):
        prob = softmax(score)
        step = np.zeros_like(score)
        for k in range(classes):
            grad, hess = prob[:, k] - truth[:, k], prob[:, k] * (1.0 - prob[:, k])
            content, path = grow(features, grad, hess, rate, lam, min_hess)
            step[:, k] = content["leaves"][path]
            model.append(content)
        score += step
        loss = -np.mean(np.log(np.maximum(softmax(score)[np.arange(len(labels)), labels], 1e-300)))
        print(f"round {round_index:2d} logloss {loss:.4f}", file=sys.stderr)
    return [float(value) for value in base], model


def leaf_values(tree, features):
    path = np.zeros(len(features), dtype=np.int64)
    for level in range(DEPTH):
        bits = np.zeros(len(features), dtype=np.int64)
        for index in range(1 << level):
            member = path == index
            node = tree["nodes"][(1 << level) - 1 + index]
            bits[member] = branch(node, features[member])
        path = 2 * path + bits
    return tree["leaves"][path]


def evaluate(base, model, features):
    score = np.full(len(features), base, dtype=np.float64)
    for tree in model:
        score += leaf_values(tree, features)
    return score


def evaluate_softmax(base, model, features):
    """Winning model class: class 0 when it has the highest score, else the
    highest of the others, the lowest class on a tie."""
    classes = len(base)
    score = np.tile(np.asarray(base, dtype=np.float64), (len(features), 1))
    for number, tree in enumerate(model):
        score[:, number % classes] += leaf_values(tree, features)
    return np.argmax(score, axis=1)


# ============================================================================
# Output
# ============================================================================
def write_json(path, header, base, model, threshold, names=None):
    trees = [{"nodes": content["nodes"], "leaves": [float(value) for value in content["leaves"]]}
             for content in model]
    if names is None:
        body = {"base_score": base, "score_threshold": threshold, "trees": trees}
    else:
        body = {"classes": len(names), "class_names": names, "base_scores": base,
                "score_threshold": threshold, "trees": trees}
    text = json.dumps(body, indent=1)
    Path(path).write_text('{"comment": ' + json.dumps(header) + ",\n" + text[1:].lstrip("\n") + "\n")


# ============================================================================
# Main
# ============================================================================
CLASS_NAMES = ("neutron", "gamma", "pile-up")


def main_softmax(args, work):
    classes = args.classes
    if args.trees % classes or not 1 <= args.trees <= 64:
        print(f"train_model: {args.trees} trees are not whole rounds of {classes} classes",
              file=sys.stderr)
        return 1
    records, labels = pulses(work, "train", args.seed, args.samples, args.rate)
    features, truth = match_classes(records, labels, isolation=80, gate=56, classes=classes)
    counts = np.bincount(truth, minlength=classes)
    print(f"{len(records)} records, {len(truth)} used, " +
          ", ".join(f"{count} {name}" for count, name in zip(counts, CLASS_NAMES)), file=sys.stderr)

    base, model = fit_softmax(features.astype(np.float64), truth, classes, args.trees // classes,
                              args.learning_rate, lam=1.0, min_hess=2.0)
    winner = evaluate_softmax(base, model, features.astype(np.float64))
    for k in range(classes):
        member = truth == k
        print(f"training accuracy {CLASS_NAMES[k]} {np.mean(winner[member] == k):.4f}",
              file=sys.stderr)
    print(f"training accuracy {np.mean(winner == truth):.4f}", file=sys.stderr)

    header = (f"generated by dv/scripts/train_model.py --classes {classes} --seed {args.seed} "
              f"--trees {args.trees} --samples {args.samples} --rate {args.rate:g} "
              f"--learning-rate {args.learning_rate:g} --json {args.json}")
    write_json(ROOT / args.json, header, base, model, 0.0, list(CLASS_NAMES[:classes]))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--classes", type=int, default=1, choices=(1, 2, 3))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trees", type=int, default=32)
    parser.add_argument("--samples", type=int, default=24000000)
    parser.add_argument("--rate", type=float, default=200000.0)
    parser.add_argument("--learning-rate", type=float, default=0.3)
    parser.add_argument("--work", default="build/model_train")
    parser.add_argument("--json", default="dv/tests/cases/model_trained.json")
    args = parser.parse_args()

    work = (ROOT / args.work).resolve()
    build_tools(work)
    if args.classes > 1:
        return main_softmax(args, work)
    records, labels = pulses(work, "train", args.seed, args.samples, args.rate)
    features, classes = match(records, labels, isolation=80)
    print(f"{len(records)} records, {len(classes)} clean, {classes.mean():.3f} neutron",
          file=sys.stderr)

    base, model = fit(features.astype(np.float64), classes, args.trees, args.learning_rate,
                      lam=1.0, min_hess=2.0)
    threshold = 0.0
    float_class = evaluate(base, model, features.astype(np.float64)) >= threshold
    print(f"training accuracy {np.mean(float_class == classes):.4f}", file=sys.stderr)
    ratios = sum(node["type"] == "ratio" for tree in model for node in tree["nodes"])
    print(f"{ratios} ratio nodes in {len(model)} trees", file=sys.stderr)

    header = (f"generated by dv/scripts/train_model.py --seed {args.seed} --trees {args.trees} "
              f"--samples {args.samples} --rate {args.rate:g} --learning-rate {args.learning_rate:g}")
    write_json(ROOT / args.json, header, base, model, threshold)
    return 0


if __name__ == "__main__":
    sys.exit(main())
