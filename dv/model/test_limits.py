"""Largest limb counts that the capacity rule lets run, as the documents state them."""
import subprocess

# Output of "snk_model_check limits"; README.rst and the known-issues list quote it
TABLE = """\
======= ===== ========= ========= ========= ========= ========= ========
Build   N     ROTSUM    ROTSUM    ROTSUM    CONV 3x3  CONV 3x3  CONV 3x3
              R=1 O=1   R=8 O=1   R=8 O=8   8x8x4     32x32     accuracy
======= ===== ========= ========= ========= ========= ========= ========
full    2^12  32        32        32        32        32        DESC
full    2^13  32        32        32        32        32        32
full    2^14  32        32        22 (21)   32        17        21
full    2^15  12 (11)   12 (11)   none      12        none      none
full    2^16  2         2         none      none      none      none
reduced 2^12  11 (10)   11 (10)   none      11        5         DESC
======= ===== ========= ========= ========= ========= ========= ========
"""


def test_limits_table(model_bin):
    run = subprocess.run([str(model_bin), "limits"], capture_output=True, text=True)
    print(run.stdout)
    assert run.returncode == 0, run.stdout + run.stderr
    assert "sweep agrees with the model's prediction" in run.stdout
    assert "first gap" not in run.stdout, "some n below a limit fails with every dnum and k"
    assert TABLE in run.stdout
