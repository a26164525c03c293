#!/usr/bin/env python3
import argparse
import os
import sys
import time
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_runner


def main():
    parser = argparse.ArgumentParser(description="run one unit testbench case on a gate-level netlist in Icarus")
    parser.add_argument("--top", required=True)
    parser.add_argument("--test-dir", required=True, type=Path)
    parser.add_argument("--module", required=True)
    parser.add_argument("--testcase", required=True)
    parser.add_argument("--build-dir", required=True, type=Path)
    parser.add_argument("--parameters", default="", help="the build's parameters, NAME=VALUE,NAME=VALUE")
    parser.add_argument("--env", action="append", default=[], help="NAME=VALUE for the testbench")
    parser.add_argument("sources", nargs="+", type=Path)
    args = parser.parse_args()

    for source in args.sources:
        if not source.is_file():
            sys.exit(f"error: {source} not found")
    test_dir = args.test_dir.resolve()
    dv_dir = test_dir.parent.parent
    build_dir = args.build_dir.resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    # the netlist has lost its parameters, so the testbench reads the build's values from ALQ_PARAM_<name>
    extra_env = {}
    for item in filter(None, args.parameters.split(",")):
        name, separator, value = item.partition("=")
        if not separator or not name or not value:
            sys.exit(f"error: parameter {item!r} is not NAME=VALUE")
        extra_env[f"ALQ_PARAM_{name}"] = value
    extra_env.update(item.split("=", 1) for item in args.env)

    # the runner hands its own sys.path to the simulator
    sys.path[:0] = [str(test_dir), str(dv_dir)]
    start = time.monotonic()
    runner = get_runner("icarus")
    runner.build(
        sources=[source.resolve() for source in args.sources],
        hdl_toplevel=args.top,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    try:
        runner.test(
            test_module=args.module,
            hdl_toplevel=args.top,
            hdl_toplevel_lang="verilog",
            testcase=args.testcase,
            seed=1,
            build_dir=build_dir,
            test_dir=build_dir,
            results_xml=str(results),
            extra_env={**os.environ, **extra_env},
        )
    except SystemExit:
        pass

    if not results.is_file():
        sys.exit(f"error: {args.testcase} left no results")
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    if not cases or failed:
        sys.exit(f"error: {args.testcase} on {args.top}: {len(cases)} run, failed {failed}")
    print(f"{args.testcase} pass in {time.monotonic() - start:.0f} s")


if __name__ == "__main__":
    main()
