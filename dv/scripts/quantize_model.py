#!/usr/bin/env python3
# ============================================================================
# quantize_model.py : float tree model to the block's APB writes
# ============================================================================
"""Quantize a float64 tree model (train_model.py's JSON) into APB writes.

The choices, node by node and word by word:

- Threshold node, f_i >= t. The threshold is ceil(t), clamped to the signed
  21-bit feature range. Features are integers, so f_i >= t and
  f_i >= ceil(t) agree on every feature value and the node is exact.
- Ratio node, f_i >= r f_j. Every shift k from 0 to 15 is tried with
  c = round(r 2^k), and pairs with c above 4095 are skipped. The pair with
  the smallest |c / 2^k - r| is kept, the smaller k on a tie. A negative r is
  taken as 0 and an r above 4095 as c = 4095, k = 0. The node can differ from
  the float node only where f_i lies between r f_j and (c / 2^k) f_j.
- Leaves and base score. One scale s for the whole model, the largest that
  keeps every leaf and the base score within 16 signed bits,
  s = 32767 / max(|leaf|, |base score|). Each value is round(v s).
- Score threshold. ceil(threshold s), in 24 signed bits, written to every
  channel's CH_SCORE_THRESHOLD. The integer score is compared with it as the
  float score is compared with the threshold, so only leaf rounding, at most
  half a step per tree and the base, moves a decision.

A softmax model (a JSON with "classes") is quantized the same way, with the
one scale taken over every leaf and every base score. MODEL, CLASSES and all
four base scores are written. CLASSES.N is the class count, and the map
gives each model class the decision class of its name (neutron, gamma or
pile-up), with an unused class mapped to gamma. The threshold applies to the
margin m of model class 0, so a float threshold of 0 (class 0 wins when its
float score is the highest) becomes 0.

Each output line is ADDR DATA in hexadecimal. A summary of the choices goes
to standard error.
"""

import argparse
import json
import math
import sys
from collections import Counter
from pathlib import Path

FEATURE_MIN = -(1 << 20)
FEATURE_MAX = (1 << 20) - 1
SHIFT_MAX = 15
CONSTANT_MAX = 4095
LEAF_MAX = 32767
SCORE_MIN = -(1 << 23)
SCORE_MAX = (1 << 23) - 1
NODES = 63
LEAVES = 64
MODEL_WINDOW = 0x8000
TREE_STRIDE = 0x200
LEAF_OFFSET = 0x100
REG_MODEL = 0x0018
REG_BASE_SCORE = 0x001C
REG_CLASSES = 0x007C
REG_BASE_SCORES = (0x001C, 0x0080, 0x0084, 0x0088)
MODEL_CLASSES = 4
CLASS_CODES = {"gamma": 0, "neutron": 1, "pile-up": 2}
CH_SCORE_THRESHOLD = 0x0428
CHANNEL_STRIDE = 0x40
CHANNELS = 16


# ============================================================================
# Nodes
# ============================================================================
def quantize_threshold(threshold):
    return min(max(math.ceil(threshold), FEATURE_MIN), FEATURE_MAX)


def quantize_ratio(ratio):
    """Shift and constant whose c / 2^k is nearest to ratio."""
    if ratio <= 0.0:
        return 0, 0
    if ratio >= CONSTANT_MAX:
        return 0, CONSTANT_MAX
    best = None
    for shift in range(SHIFT_MAX + 1):
        constant = round(ratio * (1 << shift))
        if constant > CONSTANT_MAX:
            break
        error = abs(constant / (1 << shift) - ratio)
        if best is None or error < best[0]:
            best = (error, shift, constant)
    return best[1], best[2]


def node_word(node):
    if node["type"] == "ratio":
        shift, constant = quantize_ratio(node["ratio"])
        return ((1 << 24) | (node["i"] << 21) | (node["j"] << 18) | (shift << 14) |
                (constant << 2)), (shift, constant)
    threshold = quantize_threshold(node["threshold"])
    return (node["feature"] << 21) | (threshold & 0x1FFFFF), None


# ============================================================================
# Scores
# ============================================================================
def base_scores(model):
    if "classes" in model:
        return [float(value) for value in model["base_scores"]]
    return [float(model["base_score"])]


def leaf_scale(model):
    largest = max(abs(value) for value in base_scores(model))
    for tree in model["trees"]:
        largest = max([largest] + [abs(float(value)) for value in tree["leaves"]])
    return LEAF_MAX / largest if largest > 0.0 else 1.0


def quantize_leaf(value, scale):
    return min(max(round(value * scale), -LEAF_MAX - 1), LEAF_MAX)


def quantize_score_threshold(threshold, scale):
    return min(max(math.ceil(threshold * scale), SCORE_MIN), SCORE_MAX)


def classes_word(names):
    word = len(names)
    for k in range(MODEL_CLASSES):
        code = CLASS_CODES[names[k]] if k < len(names) else CLASS_CODES["gamma"]
        word |= code << (8 + 2 * k)
    return word


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("model", help="float model, JSON")
    parser.add_argument("apb", help="APB writes to write")
    args = parser.parse_args()

    model = json.loads(Path(args.model).read_text())
    trees = model["trees"]
    if not 1 <= len(trees) <= 64:
        print(f"quantize_model: {len(trees)} trees, the block takes 1 to 64", file=sys.stderr)
        return 1
    if "classes" in model and not (1 <= model["classes"] <= MODEL_CLASSES and
                                   len(model["class_names"]) == model["classes"] and
                                   len(model["base_scores"]) == model["classes"] and
                                   set(model["class_names"]) <= set(CLASS_CODES)):
        print("quantize_model: the classes, class names and base scores do not agree",
              file=sys.stderr)
        return 1

    scale = leaf_scale(model)
    shifts = Counter()
    ratio_error = 0.0
    leaf_error = 0.0
    command = f"dv/scripts/quantize_model.py {args.model} {args.apb}"
    lines = [f"# generated by {command}",
             f"# from a model {model.get('comment', 'without a comment')}"]

    for index, tree in enumerate(trees):
        if len(tree["nodes"]) != NODES or len(tree["leaves"]) != LEAVES:
            print(f"quantize_model: tree {index} is not a complete depth-6 tree", file=sys.stderr)
            return 1
        window = MODEL_WINDOW + TREE_STRIDE * index

        # Node words in heap order
        for position, node in enumerate(tree["nodes"]):
            word, ratio = node_word(node)
            if ratio is not None:
                shifts[ratio[0]] += 1
                ratio_error = max(ratio_error, abs(ratio[1] / (1 << ratio[0]) - node["ratio"]))
            lines.append(f"{window + 4 * position:04X} {word:08X}")

        # Leaf pairs, leaf 0 in the low half
        leaves = [quantize_leaf(float(value), scale) for value in tree["leaves"]]
        for value, fixed in zip(tree["leaves"], leaves):
            leaf_error = max(leaf_error, abs(fixed - float(value) * scale))
        for pair in range(LEAVES // 2):
            word = (leaves[2 * pair] & 0xFFFF) | ((leaves[2 * pair + 1] & 0xFFFF) << 16)
            lines.append(f"{window + LEAF_OFFSET + 4 * pair:04X} {word:08X}")

    bases = [quantize_leaf(value, scale) for value in base_scores(model)]
    threshold = quantize_score_threshold(float(model["score_threshold"]), scale)
    lines.append(f"{REG_MODEL:04X} {len(trees):08X}")
    if "classes" in model:
        lines.append(f"{REG_CLASSES:04X} {classes_word(model['class_names']):08X}")
        bases += [0] * (MODEL_CLASSES - len(bases))
    for address, base in zip(REG_BASE_SCORES, bases):
        lines.append(f"{address:04X} {base & 0xFFFF:08X}")
    for channel in range(CHANNELS):
        lines.append(f"{CH_SCORE_THRESHOLD + CHANNEL_STRIDE * channel:04X} {threshold & 0xFFFFFF:08X}")
    Path(args.apb).write_text("\n".join(lines) + "\n")

    print(f"{len(trees)} trees, leaf scale {scale:.6f} per unit score, base scores "
          f"{', '.join(str(base) for base in bases)}, score threshold {threshold}", file=sys.stderr)
    print(f"largest leaf rounding {leaf_error:.4f} steps, largest ratio error {ratio_error:.3e}",
          file=sys.stderr)
    print("ratio nodes by shift: " +
          ", ".join(f"k = {shift}: {count}" for shift, count in sorted(shifts.items())),
          file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
