# =============================================================================
# test_known_failures.py : XFAIL only for runs equal to the model
# =============================================================================
import json
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT))

import run_tests as runner  # noqa: E402
from dv.model import fixed_regs as fr  # noqa: E402
from dv.model.fixed_stimulus import Timeline, to_codes  # noqa: E402
from dv.model.replay import replay  # noqa: E402

CHECKER = ROOT / "dv/tb/check.py"
TEST = "top.est_m63_timing"
KNOWN = {TEST: "convergence figure missed"}
MISS = "convergence: mean-square parameter error not below 1e-6"

# Testbench log of a run that missed its figure and ended normally
MISSED_LOG = [f"TARGET MISSED cycle 6512: {MISS}",
              f"ERROR cycle 6512: {MISS}",
              "TEST FAILED est_m63_timing: 1 errors"]


# -----------------------------------------------------------------------------
# Run folders
# -----------------------------------------------------------------------------
def write_meta(folder, errors=1, missed=(MISS,), figure="2.1e-06 1.4e-06 8.0e-07"):
    lines = ["latency 106", f"convergence {figure}"]
    lines += [f"missed {text}" for text in missed]
    lines += ["cycles 170", f"errors {errors}"]
    (folder / "meta.txt").write_text("\n".join(lines) + "\n")


@pytest.fixture(scope="module")
def run_folder(tmp_path_factory):
    """Outputs of a run that equals the model and missed its convergence figure.

    The observed records are the model's own replay of the timeline, which is
    what the testbench records from RTL that equals the model.
    """
    folder = tmp_path_factory.mktemp("runs") / "est_m63_timing"
    folder.mkdir()
    timeline = Timeline()
    for block in range(160):
        phase = 2 * np.pi * 0.0137 * (16 * block + np.arange(16))
        timeline.port(to_codes(0.5 * np.sin(phase)))
    timeline.read(fr.REG_CTRL)
    for _ in range(8):
        timeline.port()
    (folder / "timeline.txt").write_text("\n".join(timeline.text()) + "\n")
    (folder / "observed.txt").write_text("\n".join(replay(timeline.text())) + "\n")
    write_meta(folder)
    return folder


def copy_run(source, target):
    shutil.copytree(source, target)
    return target


def change_beat(folder):
    """Flips the low bit of lane 0 of the first output beat; returns its cycle."""
    path = folder / "observed.txt"
    lines = path.read_text().splitlines()
    index = next(i for i, line in enumerate(lines) if line.startswith("B "))
    kind, cycle, data, user = lines[index].split()
    lines[index] = f"{kind} {cycle} {int(data, 16) ^ 1:064x} {user}"
    path.write_text("\n".join(lines) + "\n")
    return int(cycle, 16)


def check(folder):
    result = subprocess.run([sys.executable, str(CHECKER), str(folder)], cwd=ROOT,
                            capture_output=True, text=True, timeout=600)
    return result.returncode, result.stdout + result.stderr


def label(kind):
    group = runner.Group("top", "sim")
    test = runner.Test(TEST, group)
    runner.fail(test, kind, "")
    return runner.report_line(test, KNOWN).split()[0]


# -----------------------------------------------------------------------------
# check.py and its classification
# -----------------------------------------------------------------------------
def test_missed_figure_alone_is_xfail(run_folder):
    code, text = check(run_folder)
    assert code == runner.CHECK_TARGET_EXIT, text
    assert "records differ" not in text
    assert f"TARGET MISSED testbench: {MISS}" in text
    kind, _ = runner.check_result(code, text)
    assert kind == "target"
    assert label(kind) == "XFAIL"


def test_changed_beat_is_unexpected(run_folder, tmp_path):
    folder = copy_run(run_folder, tmp_path / "est_m63_timing")
    cycle = change_beat(folder)
    code, text = check(folder)
    assert code == 1, text
    assert "exact match: 1 records differ" in text
    assert f"observed B cycle {cycle} " in text
    assert "TARGET MISSED" not in text
    kind, detail = runner.check_result(code, text)
    assert kind == "check"
    assert "1 records differ from the bit-accurate model" in detail
    assert label(kind) == "FAIL"


@pytest.mark.parametrize("errors, missed, figure, reason", [
    (2, (MISS,), "2.1e-06 1.4e-06 8.0e-07", "1 of them not a missed figure"),
    (1, (MISS,), "9.0e-07 4.0e-07 2.0e-07", "the figure notes show 0 missed"),
    (1, (), "2.1e-06 1.4e-06 8.0e-07", "the figure notes show 1 missed"),
    (0, (MISS,), "2.1e-06 1.4e-06 8.0e-07", "0 errors, 1 of them missed figures"),
])
def test_error_count_must_match_the_figures(run_folder, tmp_path, errors, missed, figure,
                                            reason):
    folder = copy_run(run_folder, tmp_path / "est_m63_timing")
    write_meta(folder, errors, missed, figure)
    code, text = check(folder)
    assert code == 1, text
    assert reason in text
    assert runner.check_result(code, text)[0] == "check"


@pytest.mark.parametrize("damage", ["observed.txt", "timeline.txt", "errors line"])
def test_broken_run_is_unexpected(run_folder, tmp_path, damage):
    folder = copy_run(run_folder, tmp_path / "est_m63_timing")
    if damage == "errors line":
        meta = folder / "meta.txt"
        meta.write_text("".join(line + "\n" for line in meta.read_text().splitlines()
                                if not line.startswith("errors")))
    else:
        (folder / damage).unlink()
    code, text = check(folder)
    assert code == 1, text
    assert runner.check_result(code, text)[0] == "check"


def test_passing_run_still_passes(run_folder, tmp_path):
    folder = copy_run(run_folder, tmp_path / "est_m63_timing")
    write_meta(folder, 0, (), "9.0e-07 4.0e-07 2.0e-07")
    code, text = check(folder)
    assert code == 0, text
    assert runner.check_result(code, text)[0] == "pass"


@pytest.mark.parametrize("code, text", [
    (runner.CHECK_TARGET_EXIT, "TEST FAILED x\n"),
    (runner.CHECK_TARGET_EXIT, "TARGET MISSED x\n"),
    (1, "TARGET MISSED x\nTEST FAILED x\n"),
    (runner.CHECK_TARGET_EXIT, "TARGET MISSED x\nTEST FAILED x\nTEST FAILED y\n"),
    (0, "TARGET MISSED x\nTEST PASSED\n"),
    (0, ""),
    (None, "TARGET MISSED x\nTEST FAILED x\n"),
])
def test_unclear_check_output_is_a_failure(code, text):
    assert runner.check_result(code, text)[0] == "check"


# -----------------------------------------------------------------------------
# Runner path through a stand-in simulator
# -----------------------------------------------------------------------------
# The stand-in copies a prepared run folder to +outdir, prints a testbench log
# and exits, so run_sim takes every step it takes for tb_top.
SIMULATOR = """#!{python}
import json, shutil, sys, time
setting = json.load(open({setting!r}))
outdir = next(arg.split("=", 1)[1] for arg in sys.argv if arg.startswith("+outdir="))
if setting["source"]:
    shutil.copytree(setting["source"], outdir, dirs_exist_ok=True)
print("\\n".join(setting["log"]), flush=True)
time.sleep(setting["sleep"])
sys.exit(setting["code"])
"""


def run_with(tmp_path, source, log, code=0, sleep=0.0, timeout=60):
    build = tmp_path / "build"
    binary = build / "top/obj/tb_top"
    binary.parent.mkdir(parents=True)
    setting = tmp_path / "setting.json"
    setting.write_text(json.dumps({"source": str(source) if source else "", "log": log,
                                   "code": code, "sleep": sleep}))
    binary.write_text(SIMULATOR.format(python=sys.executable, setting=str(setting)))
    binary.chmod(0o755)
    group = runner.Group("top", "sim", directory=ROOT / "dv/tb", top="tb_top")
    test = runner.Test(TEST, group, ["+test=est_m63_timing"])
    runner.run_sim(group, test, build, 1, timeout, sys.executable)
    checked = (build / "top/est_m63_timing.check.log").is_file()
    return test, runner.report_line(test, KNOWN).split()[0], checked


def test_runner_missed_figure_is_xfail(run_folder, tmp_path):
    test, shown, checked = run_with(tmp_path, run_folder, MISSED_LOG)
    assert (test.kind, shown, checked) == ("target", "XFAIL", True)
    assert runner.expected_failure(test, KNOWN)


def test_runner_changed_beat_fails(run_folder, tmp_path):
    source = copy_run(run_folder, tmp_path / "source")
    change_beat(source)
    test, shown, checked = run_with(tmp_path, source, MISSED_LOG)
    assert (test.kind, shown, checked) == ("check", "FAIL", True)
    assert "records differ from the bit-accurate model" in test.detail


def test_runner_missing_output_fails(tmp_path):
    test, shown, checked = run_with(tmp_path, None, MISSED_LOG)
    assert (test.kind, shown, checked) == ("check", "FAIL", True)


def test_runner_crash_fails_unchecked(run_folder, tmp_path):
    log = MISSED_LOG + ["%Error: tb_top.sv:120: Assertion failed"]
    test, shown, checked = run_with(tmp_path, run_folder, log, code=134)
    assert (test.kind, shown, checked) == ("run", "FAIL", False)


def test_runner_timeout_fails_unchecked(run_folder, tmp_path):
    test, shown, checked = run_with(tmp_path, run_folder, MISSED_LOG, sleep=30, timeout=2)
    assert (test.kind, shown, checked) == ("timeout", "FAIL", False)


def test_runner_other_testbench_error_fails_unchecked(run_folder, tmp_path):
    log = ["ERROR cycle 12: beat mismatch", "TEST FAILED est_m63_timing: 1 errors"]
    test, shown, checked = run_with(tmp_path, run_folder, log)
    assert (test.kind, shown, checked) == ("run", "FAIL", False)


def test_runner_passing_run_passes(run_folder, tmp_path):
    source = copy_run(run_folder, tmp_path / "source")
    write_meta(source, 0, (), "9.0e-07 4.0e-07 2.0e-07")
    test, shown, checked = run_with(tmp_path, source, ["TEST PASSED est_m63_timing"])
    assert (test.status, shown, checked) == ("PASS", "XPASS", True)
