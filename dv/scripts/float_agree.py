#!/usr/bin/env python3
# ============================================================================
# float_agree.py : decisions against a float64 evaluation of the trees
# ============================================================================
"""Compare recorded decisions with a float64 NumPy evaluation of the model.

The model is the unquantized float model of train_model.py, so a miss is a
decision that quantization moved. A records file has one event a line:
channel, class, score and features 0 to 7 in decimal (further columns are
ignored). Every miss is printed with its distance to the score threshold and
to the nearest node threshold on the float path. A threshold node's distance
is |f_i - t| and a ratio node's |f_i - r f_j|, both in feature units.
Agreement below 99.8% fails.

Several records files, such as the shards of one run on different seeds, are
judged as one set of events, and a miss then also names its file. A file
with fewer records than --min-records, or a set with fewer events than
--min-events, fails.

A softmax model (a JSON with "classes") is compared by its winning model
class, on every record, including those that a flag decides. Each line then
also holds the recorded winning model class after the features, in column 12
counted from 1, or in the column that --class-column gives (14 for the output
of cm_feature_dump). The float winner is model class 0 when the margin
s_0 - max(s_1 .. s_(n - 1)) is at least the score threshold, and otherwise
the highest of the other classes, the lowest class on a tie. A miss is
printed with the distance of the float margin to the threshold, the gap
between the two best other classes (n of 3 and 4) and the nearest node
threshold on the float path.
"""

import argparse
import json
import sys

import numpy as np

AGREEMENT_MIN = 99.8
DEPTH = 6


def load_records(path, columns=11):
    rows = []
    with open(path) as file:
        for number, line in enumerate(file, 1):
            words = line.replace(",", " ").split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) < columns:
                raise ValueError(f"{path}:{number}: expected {columns} columns")
            rows.append([int(word) for word in words[:columns]])
    return np.array(rows, dtype=np.int64).reshape(-1, columns)


def load_shards(paths, columns, min_records):
    """Records of every file in turn, and the file and line index of each."""
    parts, sources, indices = [], [], []
    for number, path in enumerate(paths):
        records = load_records(path, columns)
        print(f"{path}: {len(records)} records")
        if len(records) < min_records:
            raise ValueError(f"{path}: {len(records)} records, fewer than {min_records}")
        parts.append(records)
        sources.append(np.full(len(records), number, dtype=np.int64))
        indices.append(np.arange(len(records), dtype=np.int64))
    return np.concatenate(parts), np.concatenate(sources), np.concatenate(indices)


def event_name(paths, sources, indices, index):
    """A miss's event number, within its own file where there are several."""
    if len(paths) == 1:
        return f"event {index}"
    return f"event {indices[index]} of {paths[sources[index]]}"


def node_test(node, features):
    """Branch bits and distances to the node's boundary."""
    value = features[:, node["i"] if node["type"] == "ratio" else node["feature"]].astype(np.float64)
    if node["type"] == "ratio":
        bound = float(node["ratio"]) * features[:, node["j"]].astype(np.float64)
    else:
        bound = np.full(len(features), float(node["threshold"]))
    return value >= bound, np.abs(value - bound)


def evaluate(model, features):
    """Scores, one column per model class, and the nearest node boundary."""
    count = len(features)
    classes = int(model.get("classes", 1))
    base = model["base_scores"] if "classes" in model else [model["base_score"]]
    score = np.tile(np.asarray(base, dtype=np.float64), (count, 1))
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
        score[:, number % classes] += np.asarray(tree["leaves"], dtype=np.float64)[path]
    return score, nearest, where


def winners(score, threshold):
    """Margin of model class 0, winning model class and the gap between the
    two best other classes."""
    count, classes = score.shape
    others = score[:, 1:]
    margin = score[:, 0] - (others.max(axis=1) if classes > 1 else 0.0)
    best = 1 + (np.argmax(others, axis=1) if classes > 1 else np.zeros(count, dtype=np.int64))
    winner = np.where(margin >= threshold, 0, best)
    gap = np.full(count, np.inf)
    if classes > 2:
        ordered = np.sort(others, axis=1)
        gap = ordered[:, -1] - ordered[:, -2]
    return margin, winner, gap


def agree_classes(records, model, column, name):
    features = records[:, 3:11]
    recorded = records[:, column - 1]
    margins = (records[:, 2] + (1 << 23)) % (1 << 24) - (1 << 23)
    score, nearest, where = evaluate(model, features)
    threshold = float(model["score_threshold"])
    margin, expected, gap = winners(score, threshold)

    misses = np.nonzero(expected != recorded)[0]
    for index in misses:
        tree, position = where[index]
        kind = model["trees"][tree]["nodes"][position]["type"]
        print(f"miss: {name(index)} channel {records[index, 0]} class {records[index, 1]} "
              f"model class {recorded[index]} float model class {expected[index]} "
              f"margin {margins[index]} float margin {margin[index]:.6f} "
              f"margin distance {abs(margin[index] - threshold):.6f} "
              f"class gap {gap[index]:.6f} "
              f"node threshold distance {nearest[index]:.3f} (tree {tree} node {position} {kind})")
    counts = np.bincount(recorded, minlength=4)
    print("recorded model classes: " + ", ".join(f"{k}: {counts[k]}" for k in range(4)))
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("records", nargs="+")
    parser.add_argument("model")
    parser.add_argument("--class-column", type=int, default=12,
                        help="column of the recorded model class, counted from 1")
    parser.add_argument("--min-records", type=int, default=1,
                        help="fewest records that each file must hold")
    parser.add_argument("--min-events", type=int, default=1,
                        help="fewest events of all files together")
    args = parser.parse_args()
    paths = args.records

    try:
        model = json.load(open(args.model))
        multi = "classes" in model
        if multi and args.class_column < 12:
            raise ValueError("the model class column must follow the features")
        records, sources, indices = load_shards(paths, args.class_column if multi else 11,
                                                args.min_records)
    except (OSError, ValueError) as error:
        print(f"float_agree: {error}")
        return 1
    if len(records) == 0:
        print("float_agree: no records")
        return 1
    if len(records) < args.min_events:
        print(f"float_agree: {len(records)} events, fewer than {args.min_events}")
        return 1

    def name(index):
        return event_name(paths, sources, indices, index)

    if multi:
        misses = agree_classes(records, model, args.class_column, name)
        agreement = 100.0 * (len(records) - len(misses)) / len(records)
        print(f"{len(records)} events, {len(misses)} misses, agreement {agreement:.3f}%")
        return 0 if agreement >= AGREEMENT_MIN else 1

    classes = records[:, 1]
    scores = (records[:, 2] + (1 << 23)) % (1 << 24) - (1 << 23)
    features = records[:, 3:11]
    score, nearest, where = evaluate(model, features)
    score = score[:, 0]
    threshold = float(model["score_threshold"])
    flags = features[:, 7]
    expected = np.where(flags & 1, 3, np.where(flags & 2, 2, (score >= threshold).astype(np.int64)))

    misses = np.nonzero(expected != classes)[0]
    for index in misses:
        tree, position = where[index]
        kind = model["trees"][tree]["nodes"][position]["type"]
        print(f"miss: {name(index)} channel {records[index, 0]} class {classes[index]} "
              f"float class {expected[index]} score {scores[index]} float score {score[index]:.6f} "
              f"score threshold distance {abs(score[index] - threshold):.6f} "
              f"node threshold distance {nearest[index]:.3f} (tree {tree} node {position} {kind})")
    agreement = 100.0 * (len(records) - len(misses)) / len(records)
    print(f"{len(records)} events, {len(misses)} misses, agreement {agreement:.3f}%")
    return 0 if agreement >= AGREEMENT_MIN else 1


if __name__ == "__main__":
    sys.exit(main())
