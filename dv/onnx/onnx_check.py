#!/usr/bin/env python3
# Independent check of class sums with onnxruntime

import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper

NUM_FEATURES = 32
EXACT_LIMIT = 1 << 24


class Model:
    def __init__(self, line_no, tenant, nout, base):
        self.line_no = line_no
        self.tenant = tenant
        self.nout = nout
        self.base = base
        self.trees = {}
        self.nodes = {}
        self.leaves = {}
        self.vecs = {}
        self.sums = {}


def fail(line_no, text):
    raise ValueError(f"line {line_no}: {text}")


def parse(path):
    models = []
    with open(path) as handle:
        for line_no, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            kind = words[0]
            try:
                values = [int(word) for word in words[1:]]
            except ValueError:
                fail(line_no, f"not a decimal integer in '{line.strip()}'")

            # Open a model section
            if kind == "model":
                if len(values) != 10:
                    fail(line_no, "model needs tenant, nout and eight bases")
                if not 1 <= values[1] <= 8:
                    fail(line_no, f"nout {values[1]} outside 1..8")
                models.append(Model(line_no, values[0], values[1], values[2:]))
                continue
            if not models:
                fail(line_no, f"'{kind}' before the first model line")
            model = models[-1]

            # Collect the items of the current model
            if kind == "tree":
                if len(values) != 3 or not 0 <= values[0] <= 127 or not 0 <= values[2] <= 6:
                    fail(line_no, "tree needs an id 0..127, a class and a depth 0..6")
                if values[0] in model.trees:
                    fail(line_no, f"tree {values[0]} given twice")
                model.trees[values[0]] = (values[1], values[2])
            elif kind == "node":
                if len(values) != 4:
                    fail(line_no, "node needs tree, pos, feature and threshold")
                tree, pos, feature, threshold = values
                if not 0 <= feature < NUM_FEATURES:
                    fail(line_no, f"feature {feature} outside 0..31")
                if not 0 <= threshold < EXACT_LIMIT:
                    fail(line_no, f"threshold {threshold} not below 2^24")
                model.nodes[(tree, pos)] = (feature, threshold)
            elif kind == "leaf":
                if len(values) != 3 or not -32768 <= values[2] <= 32767:
                    fail(line_no, "leaf needs tree, index and a 16-bit signed value")
                model.leaves[(values[0], values[1])] = values[2]
            elif kind == "vec":
                if len(values) != 1 + NUM_FEATURES:
                    fail(line_no, "vec needs a number and 32 keys")
                if any(not 0 <= key < EXACT_LIMIT for key in values[1:]):
                    fail(line_no, "a key is not below 2^24")
                model.vecs[values[0]] = values[1:]
            elif kind == "sums":
                if len(values) != 1 + model.nout:
                    fail(line_no, f"sums needs a number and {model.nout} sums")
                model.sums[values[0]] = values[1:]
            else:
                fail(line_no, f"unknown item '{kind}'")
    return models


def build_ensemble(model):
    attributes = {
        "nodes_treeids": [],
        "nodes_nodeids": [],
        "nodes_featureids": [],
        "nodes_values": [],
        "nodes_modes": [],
        "nodes_truenodeids": [],
        "nodes_falsenodeids": [],
        "target_treeids": [],
        "target_nodeids": [],
        "target_ids": [],
        "target_weights": [],
    }
    magnitude = [abs(base) for base in model.base[: model.nout]]

    # Walk each tree from the root, numbering ONNX nodes by heap position
    for tree, (cls, depth) in sorted(model.trees.items()):
        if cls >= model.nout:
            continue
        leaf_start = 1 << depth
        for (node_tree, pos) in model.nodes:
            if node_tree == tree and not 1 <= pos < leaf_start:
                fail(model.line_no, f"tree {tree} has a node at {pos}, depth {depth}")
        for index in range(leaf_start):
            if (tree, index) not in model.leaves:
                fail(model.line_no, f"tree {tree} lacks leaf {index}")

        # Number the reached positions from 0, as onnxruntime wants
        order = []
        stack = [1]
        while stack:
            pos = stack.pop()
            order.append(pos)
            if pos < leaf_start and (tree, pos) in model.nodes:
                stack += [2 * pos + 1, 2 * pos]
        number = {pos: index for index, pos in enumerate(order)}

        for pos in order:
            if pos < leaf_start and (tree, pos) in model.nodes:
                feature, threshold = model.nodes[(tree, pos)]
                attributes["nodes_modes"].append("BRANCH_LEQ")
                attributes["nodes_featureids"].append(feature)
                attributes["nodes_values"].append(float(threshold))
                attributes["nodes_truenodeids"].append(number[2 * pos])
                attributes["nodes_falsenodeids"].append(number[2 * pos + 1])
            else:
                # Take an absent node's value from its leaf words
                first = pos
                while first < leaf_start:
                    first *= 2
                words = [model.leaves[(tree, index)]
                         for index in range(first - leaf_start,
                                            first - leaf_start + first // pos)]
                if len(set(words)) != 1:
                    fail(model.line_no,
                         f"tree {tree} leaf words under absent node {pos} differ")
                attributes["nodes_modes"].append("LEAF")
                attributes["nodes_featureids"].append(0)
                attributes["nodes_values"].append(0.0)
                attributes["nodes_truenodeids"].append(0)
                attributes["nodes_falsenodeids"].append(0)
                attributes["target_treeids"].append(tree)
                attributes["target_nodeids"].append(number[pos])
                attributes["target_ids"].append(cls)
                attributes["target_weights"].append(float(words[0]))
            attributes["nodes_treeids"].append(tree)
            attributes["nodes_nodeids"].append(number[pos])
        magnitude[cls] += max(abs(model.leaves[(tree, index)])
                              for index in range(leaf_start))

    # Refuse a model whose float sums could round
    for cls, bound in enumerate(magnitude):
        if bound >= EXACT_LIMIT:
            fail(model.line_no, f"class {cls} can reach {bound}, not below 2^24")

    # Add a zero leaf for every class. onnxruntime leaves a class that no
    # leaf reaches at 0 and skips its base value.
    zero_tree = 128
    for key, value in (("nodes_treeids", zero_tree), ("nodes_nodeids", 0),
                       ("nodes_featureids", 0), ("nodes_values", 0.0),
                       ("nodes_modes", "LEAF"), ("nodes_truenodeids", 0),
                       ("nodes_falsenodeids", 0)):
        attributes[key].append(value)
    for cls in range(model.nout):
        attributes["target_treeids"].append(zero_tree)
        attributes["target_nodeids"].append(0)
        attributes["target_ids"].append(cls)
        attributes["target_weights"].append(0.0)

    node = helper.make_node(
        "TreeEnsembleRegressor",
        inputs=["keys"],
        outputs=["sums"],
        domain="ai.onnx.ml",
        n_targets=model.nout,
        aggregate_function="SUM",
        post_transform="NONE",
        base_values=[float(base) for base in model.base[: model.nout]],
        **attributes,
    )
    graph = helper.make_graph(
        [node],
        f"tenant{model.tenant}",
        [helper.make_tensor_value_info("keys", TensorProto.FLOAT, [None, NUM_FEATURES])],
        [helper.make_tensor_value_info("sums", TensorProto.FLOAT, [None, model.nout])],
    )
    proto = helper.make_model(
        graph,
        opset_imports=[helper.make_opsetid("", 17), helper.make_opsetid("ai.onnx.ml", 3)],
    )
    proto.ir_version = 8
    onnx.checker.check_model(proto)
    return proto


def main():
    if len(sys.argv) != 2:
        print("usage: onnx_check.py CHECK_FILE", file=sys.stderr)
        return 2
    path = sys.argv[1]
    print(f"onnx-check: reading {path}", flush=True)
    try:
        models = parse(path)
    except (OSError, ValueError) as error:
        print(f"onnx-check: {error}")
        print("0 passed, 1 failed")
        return 1
    if not models or not any(model.vecs for model in models):
        print("onnx-check: the file holds no vectors")
        print("0 passed, 1 failed")
        return 1

    passed = 0
    failed = 0
    for model in models:
        # Build and load the ensemble
        try:
            proto = build_ensemble(model)
            session = onnxruntime.InferenceSession(
                proto.SerializeToString(), providers=["CPUExecutionProvider"])
        except (ValueError, onnx.checker.ValidationError,
                onnxruntime.capi.onnxruntime_pybind11_state.Fail) as error:
            print(f"onnx-check: model of tenant {model.tenant}: {error}")
            failed += max(1, len(model.vecs))
            continue

        # Evaluate every vector at once
        numbers = sorted(model.vecs)
        keys = np.array([model.vecs[number] for number in numbers], dtype=np.float32)
        result = session.run(None, {"keys": keys})[0] if numbers else []
        print(f"onnx-check: tenant {model.tenant}: {len(model.trees)} trees, "
              f"nout {model.nout}, {len(numbers)} vectors", flush=True)

        # Compare each sum exactly
        mismatches = 0
        for row, number in enumerate(numbers):
            got = [int(value) for value in result[row]]
            exact = all(float(value) == int(value) for value in result[row])
            want = model.sums.get(number)
            if want is not None and exact and got == want:
                passed += 1
                continue
            failed += 1
            mismatches += 1
            if mismatches <= 10:
                print(f"onnx-check: tenant {model.tenant} vec {number}: "
                      f"onnxruntime {[float(value) for value in result[row]]}, file {want}")
        for number in sorted(set(model.sums) - set(model.vecs)):
            failed += 1
            print(f"onnx-check: tenant {model.tenant}: sums {number} has no vec")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
