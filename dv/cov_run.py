#!/usr/bin/env python3
# ============================================================================
# cov_run.py : cocotb build and run on Verilator for coverage
# ============================================================================

import argparse
import os
import sys
from pathlib import Path

import cocotb_tools.runner as runner_module
from cocotb_tools.runner import Verilator, get_runner

ROOT = Path(__file__).resolve().parents[1]


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The runner always adds --public-flat-rw, which keeps every net out of
# Verilator's optimizations. This build leaves it to the options it is given,
# and sets the make variables of the C++ compile (OPT_FAST and the like).
class CoverageVerilator(Verilator):
    def _build_command(self):
        verilate, compile_cpp = super()._build_command()
        if "--public-flat-rw" not in verilate:
            raise RuntimeError("the runner's Verilator command has changed, see cov_run.py")
        verilate.remove("--public-flat-rw")
        return [verilate, compile_cpp + self.make_options]


def build(args):
    # The top's model is the longest build of a CI run, so its C++ compile
    # takes every core this process may use rather than the runner's four.
    runner_module.MAX_PARALLEL_BUILD_JOBS = len(os.sched_getaffinity(0))
    runner = CoverageVerilator()
    runner.make_options = args.make_options
    runner.build(
        build_args=args.arguments,
        hdl_toplevel=args.toplevel,
        build_dir=Path(args.build_dir).resolve(),
        cwd=ROOT,
        always=True,
        timescale=("1ns", "1ps"),
        log_file=Path(args.build_dir).resolve() / "build.log",
    )


# ----------------------------------------------------------------------------
# Test module
# ----------------------------------------------------------------------------
# The simulator exit code is written next to the results for the results
# check, because the runner leaves the process with it on a failed run.
def test(args):
    run_dir = Path(args.run_dir).resolve()
    run_dir.mkdir(parents=True, exist_ok=True)
    for name in ("results.xml", "exit_status", "coverage.dat"):
        (run_dir / name).unlink(missing_ok=True)

    test_dir = (ROOT / args.test_dir).resolve()
    path = [str(test_dir), str(ROOT / "dv" / "model")]
    if os.environ.get("PYTHONPATH"):
        path.append(os.environ["PYTHONPATH"])
    sys.path[:0] = path[:2]

    status = 0
    try:
        runner = get_runner("verilator")
        runner.test(
            test_module=args.module,
            hdl_toplevel=args.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=Path(args.build_dir).resolve(),
            test_dir=run_dir,
            results_xml=str(run_dir / "results.xml"),
            seed=args.seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"],
            extra_env={"PYTHONPATH": os.pathsep.join(path),
                       "COCOTB_ANSI_OUTPUT": "0"},
            log_file=run_dir / "sim.log",
        )
    except SystemExit as stop:
        status = stop.code if isinstance(stop.code, int) else 1
    except Exception as error:
        print(f"{args.module}: {error}")
        status = 1
    (run_dir / "exit_status").write_text(f"{status}\n")

    if status or not (run_dir / "results.xml").is_file():
        print(f"{args.module}: simulator exit code {status}, see {run_dir}/sim.log")
    else:
        print(f"{args.module}: simulation done, see {run_dir}/sim.log")


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    build_command = commands.add_parser("build")
    build_command.add_argument("--toplevel", required=True)
    build_command.add_argument("--build-dir", required=True)
    build_command.add_argument("--make", dest="make_options", action="append", default=[],
                               help="variable setting for the make of the C++ model")
    build_command.add_argument("arguments", nargs=argparse.REMAINDER,
                               help="Verilator options and sources, after --")

    test_command = commands.add_parser("test")
    test_command.add_argument("--toplevel", required=True)
    test_command.add_argument("--build-dir", required=True)
    test_command.add_argument("--run-dir", required=True)
    test_command.add_argument("--test-dir", required=True)
    test_command.add_argument("--module", required=True)
    test_command.add_argument("--seed", type=int, default=1)

    args = parser.parse_args()
    if args.command == "build" and args.arguments[:1] == ["--"]:
        args.arguments = args.arguments[1:]
    if args.command == "build":
        build(args)
    else:
        test(args)


if __name__ == "__main__":
    main()
