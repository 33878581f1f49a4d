import math

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper, numpy_helper

import lns8

OPSET = 17
LN2 = math.log(2.0)
DB_PER_NEPER = 20.0 / math.log(10.0)
MASK_MIN = 0.5
# additive score of a slot that is outside a head's window
MASKED_SCORE = -1.0e4
# largest difference in dB allowed between the graph and NumPy
AGREE_DB = 1.0e-3


def lns_to_float(codes):
    """Exact value of LNS8 codes as float32 (zero code is zero)."""
    codes = np.asarray(codes, dtype=np.int64) & 0xFF
    exps = codes & 0x7F
    exps = np.where(exps >= 64, exps - 128, exps)
    values = np.where(codes >> 7, -1.0, 1.0) * np.exp2(exps / 8.0)
    return np.where(exps == lns8.EXP_MIN, 0.0, values).astype(np.float32)


def code_to_db(codes):
    """Mask code (-8..0) in dB."""
    return np.asarray(codes, dtype=np.float64) * (20.0 * math.log10(2.0) / 8.0)


class FloatWeights:
    def __init__(self, weights):
        self.win = lns_to_float(weights.win)
        self.layers = []
        for layer in weights.layers:
            self.layers.append({name: lns_to_float(getattr(layer, name))
                                for name in ("g1", "wq", "wk", "wv", "wo", "g2", "w1", "w2")})
        self.gf = lns_to_float(weights.gf)
        self.wout = lns_to_float(weights.wout)


# NUMPY
def _rmsnorm(x, gain):
    mean_square = np.mean(x.astype(np.float32) ** 2, dtype=np.float32)
    if mean_square == 0.0:
        return np.zeros_like(x)
    return (x / np.sqrt(mean_square) * gain).astype(np.float32)


def numpy_frame(fw, feat, history):
    """One frame in float32.

    history: per layer (keys (n, 64), values (n, 64), bias (heads, n)), the
    frames of the window, bias 0 where a head attends to the frame and
    MASKED_SCORE where not. Returns (mask_db, z, keys, values).
    """
    x = fw.win @ feat
    keys = []
    values = []
    for layer, (hist_k, hist_v, bias) in zip(fw.layers, history):
        h = _rmsnorm(x, layer["g1"])
        q = layer["wq"] @ h
        k = layer["wk"] @ h
        v = layer["wv"] @ h
        keys.append(k)
        values.append(v)
        all_k = np.vstack([hist_k, k[None, :]]).astype(np.float32)
        all_v = np.vstack([hist_v, v[None, :]]).astype(np.float32)
        o = np.zeros(lns8.NET_DIM, dtype=np.float32)
        for head in range(lns8.HEADS):
            part = slice(16 * head, 16 * head + 16)
            scores = all_k[:, part] @ q[part] * np.float32(0.25 * LN2)
            scores = scores + np.append(bias[head], 0.0).astype(np.float32)
            weights = np.exp(scores - scores.max())
            o[part] = (weights / weights.sum()) @ all_v[:, part]
        x = x + layer["wo"] @ o
        h = _rmsnorm(x, layer["g2"])
        x = x + layer["w2"] @ np.maximum(layer["w1"] @ h, 0.0)
    y = _rmsnorm(x, fw.gf)
    z = fw.wout @ y
    mask = np.maximum(1.0 / (1.0 + np.exp(-z)), MASK_MIN)
    return np.log(mask) * DB_PER_NEPER, z, keys, values


# ONNX GRAPH
def build_graph(fw):
    """The network as an ONNX graph with the window of every layer as inputs."""
    nodes = []
    inits = []
    counter = [0]

    def const(value, name=None):
        counter[0] += 1
        name = name or f"c{counter[0]}"
        inits.append(numpy_helper.from_array(np.asarray(value), name))
        return name

    def op(kind, inputs, **attrs):
        counter[0] += 1
        out = f"t{counter[0]}"
        nodes.append(helper.make_node(kind, inputs, [out], **attrs))
        return out

    def rmsnorm(x, gain):
        square = op("Mul", [x, x])
        mean = op("ReduceMean", [square], axes=[0], keepdims=1)
        positive = op("Greater", [mean, const(np.float32(0.0))])
        safe = op("Max", [mean, const(np.float32(1.0e-30))])
        inverse = op("Div", [const(np.float32(1.0)), op("Sqrt", [safe])])
        scale = op("Where", [positive, inverse, const(np.float32(0.0))])
        return op("Mul", [op("Mul", [x, scale]), const(gain)])

    inputs = [helper.make_tensor_value_info("feat", TensorProto.FLOAT, [lns8.NET_DIM])]
    outputs = []
    x = op("MatMul", [const(fw.win), "feat"])
    head_shape = const(np.array([-1, lns8.HEADS, lns8.HEAD_DIM], dtype=np.int64))
    q_shape = const(np.array([lns8.HEADS, lns8.HEAD_DIM, 1], dtype=np.int64))
    flat = const(np.array([lns8.NET_DIM], dtype=np.int64))
    row = const(np.array([1, lns8.NET_DIM], dtype=np.int64))
    own_bias = const(np.zeros((lns8.HEADS, 1), dtype=np.float32))
    for index, layer in enumerate(fw.layers):
        hist_k = f"keys{index}"
        hist_v = f"values{index}"
        bias = f"bias{index}"
        inputs += [
            helper.make_tensor_value_info(hist_k, TensorProto.FLOAT, [f"n{index}", lns8.NET_DIM]),
            helper.make_tensor_value_info(hist_v, TensorProto.FLOAT, [f"n{index}", lns8.NET_DIM]),
            helper.make_tensor_value_info(bias, TensorProto.FLOAT, [lns8.HEADS, f"n{index}"]),
        ]
        h = rmsnorm(x, layer["g1"])
        q = op("MatMul", [const(layer["wq"]), h])
        k = op("MatMul", [const(layer["wk"]), h])
        v = op("MatMul", [const(layer["wv"]), h])
        nodes.append(helper.make_node("Identity", [k], [f"key{index}"]))
        nodes.append(helper.make_node("Identity", [v], [f"value{index}"]))
        outputs += [
            helper.make_tensor_value_info(f"key{index}", TensorProto.FLOAT, [lns8.NET_DIM]),
            helper.make_tensor_value_info(f"value{index}", TensorProto.FLOAT, [lns8.NET_DIM]),
        ]

        # attention, base 2
        all_k = op("Concat", [hist_k, op("Reshape", [k, row])], axis=0)
        all_v = op("Concat", [hist_v, op("Reshape", [v, row])], axis=0)
        k_heads = op("Transpose", [op("Reshape", [all_k, head_shape])], perm=[1, 0, 2])
        v_heads = op("Transpose", [op("Reshape", [all_v, head_shape])], perm=[1, 0, 2])
        scores = op("MatMul", [k_heads, op("Reshape", [q, q_shape])])
        scores = op("Squeeze", [scores, const(np.array([2], dtype=np.int64))])
        scores = op("Mul", [scores, const(np.float32(0.25 * LN2))])
        scores = op("Add", [scores, op("Concat", [bias, own_bias], axis=1)])
        probs = op("Softmax", [scores], axis=-1)
        probs = op("Unsqueeze", [probs, const(np.array([1], dtype=np.int64))])
        o = op("Reshape", [op("MatMul", [probs, v_heads]), flat])

        # residual adds
        x = op("Add", [x, op("MatMul", [const(layer["wo"]), o])])
        h = rmsnorm(x, layer["g2"])
        u = op("Relu", [op("MatMul", [const(layer["w1"]), h])])
        x = op("Add", [x, op("MatMul", [const(layer["w2"]), u])])

    y = rmsnorm(x, fw.gf)
    z = op("MatMul", [const(fw.wout), y])
    mask = op("Max", [op("Sigmoid", [z]), const(np.float32(MASK_MIN))])
    nodes.append(helper.make_node("Mul", [op("Log", [mask]), const(np.float32(DB_PER_NEPER))], ["mask_db"]))
    nodes.append(helper.make_node("Identity", [z], ["z"]))
    outputs = [
        helper.make_tensor_value_info("mask_db", TensorProto.FLOAT, [lns8.NET_DIM]),
        helper.make_tensor_value_info("z", TensorProto.FLOAT, [lns8.NET_DIM]),
    ] + outputs
    graph = helper.make_graph(nodes, "lintel_attn_float", inputs, outputs, inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    return model


class FloatModel:
    """The float32 network with a cache of its own keys and values per frame."""

    def __init__(self, weights):
        self.fw = FloatWeights(weights)
        self.model = build_graph(self.fw)
        options = onnxruntime.SessionOptions()
        options.intra_op_num_threads = 1
        options.inter_op_num_threads = 1
        self.session = onnxruntime.InferenceSession(self.model.SerializeToString(), options,
                                                    providers=["CPUExecutionProvider"])
        self.cache = [dict() for _ in range(lns8.LAYERS)]
        self.worst_db = 0.0

    def history(self, window):
        """Window (per layer and head, frames attended) to graph inputs."""
        out = []
        for layer, heads in enumerate(window):
            frames = sorted(set().union(*[set(h) for h in heads]))
            if frames:
                keys = np.stack([self.cache[layer][f][0] for f in frames])
                values = np.stack([self.cache[layer][f][1] for f in frames])
            else:
                keys = np.zeros((0, lns8.NET_DIM), dtype=np.float32)
                values = np.zeros((0, lns8.NET_DIM), dtype=np.float32)
            bias = np.full((lns8.HEADS, len(frames)), MASKED_SCORE, dtype=np.float32)
            for head, attended in enumerate(heads):
                for f in attended:
                    bias[head, frames.index(f)] = 0.0
            out.append((keys, values, bias))
        return out

    def run_onnx(self, feat, history):
        feeds = {"feat": feat}
        for index, (keys, values, bias) in enumerate(history):
            feeds[f"keys{index}"] = keys
            feeds[f"values{index}"] = values
            feeds[f"bias{index}"] = bias
        names = ["mask_db", "z"] + [f"{kind}{i}" for i in range(lns8.LAYERS) for kind in ("key", "value")]
        result = self.session.run(names, feeds)
        keys = [result[2 + 2 * i] for i in range(lns8.LAYERS)]
        values = [result[3 + 2 * i] for i in range(lns8.LAYERS)]
        return result[0], result[1], keys, values

    def frame(self, seq, feat_codes, window=None):
        """Mask in dB for one frame; window None means an empty cache.

        Runs the graph and NumPy, checks that they agree, and stores the frame's
        keys and values under seq.
        """
        feat = lns_to_float(list(bytes(feat_codes)))
        if window is None:
            window = [[[] for _ in range(lns8.HEADS)] for _ in range(lns8.LAYERS)]
        history = self.history(window)
        mask_onnx, z_onnx, keys, values = self.run_onnx(feat, history)
        mask_np, z_np, _, _ = numpy_frame(self.fw, feat, history)
        gap = float(np.max(np.abs(mask_onnx - mask_np)))
        self.worst_db = max(self.worst_db, gap)
        assert gap <= AGREE_DB, f"ONNX and NumPy differ by {gap} dB"
        for layer in range(lns8.LAYERS):
            self.cache[layer][seq] = (keys[layer], values[layer])
        return mask_onnx.astype(np.float64)
