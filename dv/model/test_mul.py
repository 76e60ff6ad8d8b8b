"""MUL cases of the model: decryption against NumPy, keys, capacity and the expected codes."""
import math
import re
import subprocess
import time

import pytest

import mul_accuracy
from test_bconv_accumulate import PRIMES

REDUCED = ["lanes=8", "banks=8", "bank_rows=4096", "max_log_n=12"]


def run_case(model_bin, dump, *params):
    run = subprocess.run([str(model_bin), "case", str(dump), "op=3", *params],
                         capture_output=True, text=True)
    print(run.stdout)
    assert run.returncode == 0, run.stdout + run.stderr
    head = re.search(r"status (\d+) level (\d+) scale 0x([0-9a-f]+) outputs (\d+) "
                     r"streamed (\d+) keydir (-?\d+)", run.stdout)
    assert head, run.stdout
    case = dict(zip(("status", "level", "scale", "outputs", "streamed", "keydir"),
                    (int(head.group(i), 16 if i == 3 else 10) for i in range(1, 7))))
    errors = re.search(r"compare (\d+) mean (\S+) \(.*\) max (\S+) \(", run.stdout)
    if case["status"] == 0:
        assert errors, run.stdout
        case.update(compare=int(errors.group(1)), mean=float(errors.group(2)),
                    max=float(errors.group(3)))
    return case


def log2_q16(q):
    return round(math.log2(q) * 2 ** 32)


# top, special, dnum, level of A, level of B, square, rescale
PRODUCTS = {
    "product": (5, 3, 3, 5, 5, 0, 0),
    "product rescaled": (5, 3, 3, 5, 5, 0, 1),
    "square": (5, 3, 3, 5, 5, 1, 0),
    "square rescaled": (5, 3, 3, 5, 5, 1, 1),
    "A deeper": (6, 3, 3, 6, 2, 0, 1),
    "B deeper": (6, 3, 3, 3, 6, 0, 1),
    "B deeper without rescale": (6, 3, 3, 2, 5, 0, 0),
    "short final digit": (5, 2, 3, 4, 4, 0, 1),
    "short final digit, square": (6, 3, 4, 5, 6, 1, 0),
}


@pytest.mark.parametrize("name", PRODUCTS)
def test_mul_decrypts_to_numpy_product(model_bin, tmp_path, name):
    top, special, dnum, level, level_b, square, rescale = PRODUCTS[name]
    dump = tmp_path / "mul_case.txt"
    case = run_case(model_bin, dump, "log_n=12", f"top={top}", f"special={special}",
                    f"dnum={dnum}", f"level={level}", f"level_b={level_b}", f"square={square}",
                    f"rescale={rescale}", f"seed={100 + len(name)}")
    assert case["status"] == 0 and case["compare"] == 0 and case["outputs"] == 1
    mul_level = level if square else min(level, level_b)
    assert case["level"] == mul_level - rescale
    scale = 72 * 2 ** 32 - (log2_q16(PRIMES[mul_level]) if rescale else 0)
    assert case["scale"] == scale % 2 ** 48

    mean, worst = mul_accuracy.evaluate(dump)
    print(f"NumPy: mean 2^{math.log2(mean):.2f}, max 2^{math.log2(worst):.2f}")
    assert mean == pytest.approx(case["mean"], rel=1e-5)
    assert worst == pytest.approx(case["max"], rel=1e-5)
    assert mean <= mul_accuracy.MEAN_LIMIT and worst <= mul_accuracy.MAX_LIMIT
    if square:
        data = mul_accuracy.read_case(dump)
        assert (data["a"] == data["b"]).all()


def test_mul_streamed_on_the_reduced_build(model_bin, tmp_path):
    dump = tmp_path / "mul_case.txt"
    case = run_case(model_bin, dump, "log_n=12", "top=31", "special=12", "dnum=3", "rescale=1",
                    "ws_size=-2", *REDUCED)
    assert case["status"] == 0 and case["streamed"] == 1 and case["compare"] == 0
    mean, worst = mul_accuracy.evaluate(dump)
    assert mean <= mul_accuracy.MEAN_LIMIT and worst <= mul_accuracy.MAX_LIMIT


def test_mul_accuracy_aim(model_bin, tmp_path):
    """N = 2^14, scale 2^36, dnum 4, 4 special limbs, inputs in [-1, 1], one MUL with RESCALE."""
    dump = tmp_path / "mul_accuracy.txt"
    start = time.monotonic()
    case = run_case(model_bin, dump, "log_n=14", "top=11", "special=4", "dnum=4", "rescale=1",
                    "seed=2026")
    assert time.monotonic() - start < 60
    assert case["status"] == 0 and case["level"] == 10
    run = subprocess.run(["python3", mul_accuracy.__file__, "--check", str(dump)],
                         capture_output=True, text=True)
    print(run.stdout)
    assert run.returncode == 0 and "PASS" in run.stdout


def test_relinearization_key(model_bin):
    for params in (("12", "6", "3", "3", "70"), ("12", "5", "2", "4", "71"),
                   ("14", "11", "4", "4", "72")):
        run = subprocess.run([str(model_bin), "relin", *params], capture_output=True, text=True)
        print(run.stdout)
        found = re.search(r"every prime (yes|no), largest \|e\| (\d+)", run.stdout)
        assert run.returncode == 0 and found and found.group(1) == "yes"
        assert int(found.group(2)) <= 21


def plan(model_bin, *params):
    run = subprocess.run([str(model_bin), "plan", "op=3", *params], capture_output=True,
                         text=True, check=True)
    print(run.stdout)
    return run.stdout


def test_capacity_resident_example(model_bin):
    out = plan(model_bin, "log_n=14", "top=11", "special=4", "dnum=3", "rescale=1", "ws_size=0")
    assert "level 11 R 1 O 1 unit rescale keyed mul: resident 113 spilled 0/0" in out
    assert "of 128: resident, 0 limbs, 0 bytes, code 0" in out
    assert out.rstrip().endswith("code 0")


def test_capacity_streamed_example(model_bin):
    params = ["log_n=12", "top=31", "special=12", "dnum=3", "rescale=1", *REDUCED]
    out = plan(model_bin, *params, "ws_size=3981312")
    assert re.search(r"streamed \d+ \(J=1 41, base 41\) J_max 1 H 1 J 1", out)
    assert "streamed, 216 limbs, 3981312 bytes, code 0" in out
    out = plan(model_bin, *params, "ws_size=3981248")
    assert out.rstrip().endswith("code 3")


CODES = {
    "entry without RELIN": (["mark_entry=0"], 5),
    "key header without RELIN": (["mark_key=0"], 5),
    "entry with g other than 1": (["bad_keydir=0"], 5),
    "LEVEL at level 0": (["rescale=1", "level=0"], 4),
    "LEVEL with B at level 0": (["rescale=1", "level_b=0"], 4),
    "LEVEL before KEYDIR": (["rescale=1", "level=0", "mark_entry=0"], 4),
    "LEVEL before the key header": (["rescale=1", "level=0", "mark_key=0"], 4),
    "level 0 without RESCALE": (["level=0"], 0),
    "DESC before LEVEL": (["rescale=1", "level=0", "bad_header=2"], 1),
    "DESC of B's header": (["bad_header=1", "bad_header_call=1", "mark_entry=0"], 1),
    "DESC of the mask field": (["bad_desc=2"], 1),
    "KEYDIR before CAPACITY": (["top=31", "special=12", "dnum=3", "rescale=1", "ws_size=-3",
                               "mark_key=0", *REDUCED], 5),
    "CAPACITY one beat short": (["top=31", "special=12", "dnum=3", "rescale=1", "ws_size=-3",
                                *REDUCED], 3),
}


@pytest.mark.parametrize("name", CODES)
def test_mul_codes(model_bin, name):
    params, code = CODES[name]
    base = ["top=4", "special=3", "dnum=2"]
    case = run_case(model_bin, "-", *base, *params)
    assert case["status"] == code
    # a spoilt entry 0 on top: DESC and LEVEL stay, the key checks come before CAPACITY
    assert case["keydir"] == (code if code in (1, 4) else 5)


def test_mul_predictions(model_bin):
    assert plan(model_bin, "top=4", "special=3", "dnum=2", "rescale=1", "level=0").rstrip() \
        .endswith("code 4")
    assert plan(model_bin, "top=4", "special=3", "dnum=2", "rescale=1", "level_b=0").rstrip() \
        .endswith("code 4")
    assert plan(model_bin, "top=4", "special=3", "dnum=2", "level=0").rstrip().endswith("code 0")


@pytest.mark.parametrize("mark", ["mark_entry=1", "mark_key=1"])
def test_rotsum_with_relin_mark(model_bin, mark):
    run = subprocess.run([str(model_bin), "case", "-", "op=2", "top=3", "special=2", "dnum=2",
                          "rotations=2", "rot0=0", "rot1=1", mark],
                         capture_output=True, text=True)
    print(run.stdout)
    assert run.returncode == 0 and run.stdout.startswith("status 5")
