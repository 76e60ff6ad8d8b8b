"""Largest limb counts that the capacity rule lets run, with the streamed placement."""
import subprocess

# Output of "snk_model_check limits"; README.rst and the known-issues list quote it
TABLE = """\
======= ===== ========= ========= ========= ========= ========= ========
Build   N     ROTSUM    ROTSUM    ROTSUM    CONV 3x3  CONV 3x3  CONV 3x3
              R=1 O=1   R=8 O=1   R=8 O=8   8x8x4     32x32     accuracy
======= ===== ========= ========= ========= ========= ========= ========
full    2^12  32        32        32        32        32        DESC
full    2^13  32        32        32        32        32        32
full    2^14  32        32        32        32        32        32
full    2^15  32        32        32        32        32        32
full    2^16  32        32        32        32        32        32
reduced 2^12  32        32        32        32        32        DESC
======= ===== ========= ========= ========= ========= ========= ========
"""

MUL_TABLE = """\
======= ===== =========
Build   N     MUL
======= ===== =========
full    2^12  32
full    2^13  32
full    2^14  32
full    2^15  32
full    2^16  32
reduced 2^12  32
======= ===== =========
"""


def test_limits_table(model_bin):
    run = subprocess.run([str(model_bin), "limits"], capture_output=True, text=True)
    print(run.stdout)
    assert run.returncode == 0, run.stdout + run.stderr
    assert "sweep agrees with the model's prediction" in run.stdout
    assert "first gap" not in run.stdout, "some n below a limit fails with every dnum and k"
    assert TABLE in run.stdout


def test_plan_tool(model_bin):
    """The few-limbs case of the streamed placement at 2^16, as the plan tool prints it."""
    run = subprocess.run([str(model_bin), "plan", "op=2", "log_n=16", "top=2", "special=3",
                          "dnum=1", "rotations=1", "outputs=1", "rot0=1"],
                         capture_output=True, text=True, check=True)
    assert "streamed 23 (J=1 18, base 18) J_max 1 H 1 J 1 T_d 3" in run.stdout
    assert "streamed, 9 limbs, 2654208 bytes, code 0" in run.stdout
    assert run.stdout.rstrip().endswith("code 0")


def test_limits_table_mul(model_bin):
    run = subprocess.run([str(model_bin), "limits"], capture_output=True, text=True)
    print(run.stdout)
    assert run.returncode == 0, run.stdout + run.stderr
    assert "sweep agrees with the model's prediction" in run.stdout
    assert MUL_TABLE in run.stdout
