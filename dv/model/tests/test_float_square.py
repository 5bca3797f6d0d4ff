# Float64 chain in square mode
import numpy as np

from tbx_model import BlockModel
from tbx_model.case import prepare_case
from tbx_model.floatmodel import FloatChain


def square_loopback(length=1040, windows=3, excitation=1):
    start = 1300
    ops = [{"cycle": 10, "write": "N_NEXT", "data": length},
           {"cycle": 12, "write": "FE_CONTROL", "data": 1},
           {"cycle": 14, "write": "EXCITATION", "data": excitation},
           {"cycle": 1000, "write": "COMMIT", "data": 3},
           {"cycle": start, "write": "CONTROL", "data": 1}]
    case = prepare_case({"tones": 64, "seed": 2, "cycles": start + 2 * length * windows + 400, "ops": ops,
                         "tone_set": {"kind": "random", "bank": 1, "amp": 2, "square_pairs": True, "n": length}})
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], seed=case["seed"],
                      progress=None).run()


def test_float_chain_square_tones():
    model = square_loopback()
    entry = model.completed[1]
    assert entry["window"].excite == 1
    chain = FloatChain(model).run()
    enabled = model.control.params[entry["window"].params].enable.astype(bool)
    reference = chain.demodulate(entry["window"])[enabled]
    ratio = (entry["i"] + 1j * entry["q"])[enabled] / reference
    print(f"float chain, square: gain ratio {np.abs(ratio).min():.3f} to {np.abs(ratio).max():.3f}")
    assert np.all(np.abs(np.abs(ratio) - 1) < 0.05)
    assert np.all(np.abs(np.angle(ratio)) < np.radians(3))

    # Check a sine chain would not pass for it
    entry["window"].excite = 0
    sine = FloatChain(model).run().demodulate(entry["window"])[enabled]
    assert np.max(np.abs(np.abs(sine / reference) - 1)) > 0.1
