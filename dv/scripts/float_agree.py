#!/usr/bin/env python3
# ============================================================================
# float_agree.py : decisions against a float64 evaluation of the trees
# ============================================================================
"""Compare recorded decisions with a float64 NumPy evaluation of the model.

The model is the unquantized float model of train_model.py, so a miss is a
decision that quantization moved. The records file has one event a line:
channel, class, score and features 0 to 7 in decimal (further columns are
ignored). Every miss is printed with its distance to the score threshold and
to the nearest node threshold on the float path. A threshold node's distance
is |f_i - t| and a ratio node's |f_i - r f_j|, both in feature units.
Agreement below 99.8% fails.
"""

import argparse
import json
import sys

import numpy as np

AGREEMENT_MIN = 99.8
DEPTH = 6


def load_records(path):
    rows = []
    with open(path) as file:
        for number, line in enumerate(file, 1):
            words = line.replace(",", " ").split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 11:
                raise ValueError(f"{path}:{number}: expected 11 columns")
            rows.append([int(word) for word in words[:11]])
    return np.array(rows, dtype=np.int64).reshape(-1, 11)


def node_test(node, features):
    """Branch bits and distances to the node's boundary."""
    value = features[:, node["i"] if node["type"] == "ratio" else node["feature"]].astype(np.float64)
    if node["type"] == "ratio":
        bound = float(node["ratio"]) * features[:, node["j"]].astype(np.float64)
    else:
        bound = np.full(len(features), float(node["threshold"]))
    return value >= bound, np.abs(value - bound)


def evaluate(model, features):
    count = len(features)
    score = np.full(count, float(model["base_score"]))
    nearest = np.full(count, np.inf)
    where = np.zeros((count, 2), dtype=np.int64)
    for number, tree in enumerate(model["trees"]):
        path = np.zeros(count, dtype=np.int64)
        for level in range(DEPTH):
            bits = np.zeros(count, dtype=np.int64)
            for index in range(1 << level):
                member = path == index
                if not member.any():
                    continue
                node = tree["nodes"][(1 << level) - 1 + index]
                taken, distance = node_test(node, features[member])
                bits[member] = taken
                closer = np.zeros(count, dtype=bool)
                closer[member] = distance < nearest[member]
                nearest[closer] = distance[closer[member]]
                where[closer] = (number, (1 << level) - 1 + index)
            path = 2 * path + bits
        score += np.asarray(tree["leaves"], dtype=np.float64)[path]
    return score, nearest, where


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("records")
    parser.add_argument("model")
    args = parser.parse_args()

    try:
        records = load_records(args.records)
        model = json.load(open(args.model))
    except (OSError, ValueError) as error:
        print(f"float_agree: {error}")
        return 1
    if len(records) == 0:
        print("float_agree: no records")
        return 1

    classes = records[:, 1]
    scores = (records[:, 2] + (1 << 23)) % (1 << 24) - (1 << 23)
    features = records[:, 3:11]
    score, nearest, where = evaluate(model, features)
    threshold = float(model["score_threshold"])
    flags = features[:, 7]
    expected = np.where(flags & 1, 3, np.where(flags & 2, 2, (score >= threshold).astype(np.int64)))

    misses = np.nonzero(expected != classes)[0]
    for index in misses:
        tree, position = where[index]
        kind = model["trees"][tree]["nodes"][position]["type"]
        print(f"miss: event {index} channel {records[index, 0]} class {classes[index]} "
              f"float class {expected[index]} score {scores[index]} float score {score[index]:.6f} "
              f"score threshold distance {abs(score[index] - threshold):.6f} "
              f"node threshold distance {nearest[index]:.3f} (tree {tree} node {position} {kind})")
    agreement = 100.0 * (len(records) - len(misses)) / len(records)
    print(f"{len(records)} events, {len(misses)} misses, agreement {agreement:.3f}%")
    return 0 if agreement >= AGREEMENT_MIN else 1


if __name__ == "__main__":
    sys.exit(main())
