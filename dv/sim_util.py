import fcntl
import hashlib
import inspect
import os
import re
import shutil
import sys
import uuid
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import Verilator, get_runner

REPO_ROOT = Path(__file__).resolve().parent.parent
PACKAGE = "rtl/alq_pkg.sv"
COMMON_LIST = "rtl/common.f"
WAIVERS = "rtl/verilator_waivers.vlt"

# build settings shared by every test; warnings stay fatal
BUILD_ARGS = [
    "--assert",
    "--x-initial",
    "unique",
    "--x-assign",
    "unique",
]


# coverage builds: ALQ_COVERAGE=1 adds line and user coverage to every model, and each run
# writes its own data file, because tests share build folders
COVERAGE = os.environ.get("ALQ_COVERAGE", "0") not in ("", "0")
COVERAGE_BUILD_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_EXCLUSIONS = "dv/coverage/exclusions.vlt"
COVERAGE_DATA = "build/coverage/data"


def coverage_plusargs(test_module: str) -> list[str]:
    if not COVERAGE:
        return []
    folder = REPO_ROOT / COVERAGE_DATA
    folder.mkdir(parents=True, exist_ok=True)
    test = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    name = re.sub(r"[^A-Za-z0-9.-]+", "_", f"{test}_{test_module}").strip("_")[-120:]
    return [f"+verilator+coverage+file+{folder / name}_{uuid.uuid4().hex[:8]}.dat"]


class SimFailure(AssertionError):
    pass


class BuildFailure(RuntimeError):
    pass


class _TunedVerilator(Verilator):
    def __init__(self, ports_only: bool, jobs: int, opt_fast: str | None):
        super().__init__()
        self.ports_only = ports_only
        self.jobs = jobs
        self.opt_fast = opt_fast

    def _build_command(self):
        # the runner marks every signal public_flat_rw, which keeps Verilator from optimising the
        # model and makes it several times slower, so a configuration file exposes the top's ports instead
        verilate, make = super()._build_command()
        if self.ports_only:
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
        make[make.index("-j") + 1] = str(self.jobs)
        if self.opt_fast is not None:
            make.append(f"OPT_FAST={self.opt_fast}")
        return [verilate, make]


def build_jobs() -> int:
    return len(os.sched_getaffinity(0))


def repo_path(path: str) -> Path:
    return (REPO_ROOT / path).resolve()


def _check_build_dir(build_dir: str) -> Path:
    relative = Path(build_dir)
    if relative.is_absolute() or not relative.parts or relative.parts[0] != "build":
        raise ValueError(f"build_dir must be repo-relative under build/: {build_dir}")
    return repo_path(build_dir)


def _read_results(results: Path) -> tuple[int, list[str]]:
    if not results.is_file():
        raise SimFailure(f"no results file {results}: the simulation did not finish")
    tests = 0
    failed = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        tests += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name", "?"))
    return tests, failed


def build_sim(
    toplevel: str,
    build_dir: str,
    sources: list[str] = (),
    filelists: list[str] = (),
    parameters: dict | None = None,
    defines: dict | None = None,
    extra_build_args: list[str] = (),
    timescale=("1ns", "1ps"),
    waves: bool = False,
    common_list: bool = True,
    ports_only: bool = False,
    jobs: int | None = None,
    opt_fast: str | None = None,
    shared: bool = False,
) -> Path:
    build_path = _check_build_dir(build_dir)

    # package first, then the common list, then the caller's lists and files
    package = repo_path(PACKAGE)
    build_args = list(BUILD_ARGS)
    if package.is_file():
        build_args.append(PACKAGE)
    # a test of a synthesis view leaves out the simulation models in the common list
    for filelist in [COMMON_LIST] * common_list + list(filelists):
        if not repo_path(filelist).is_file():
            raise FileNotFoundError(filelist)
        build_args += ["-f", filelist]
    source_files = [str(repo_path(source)) for source in sources]
    for source in source_files:
        if not Path(source).is_file():
            raise FileNotFoundError(source)
    build_args += list(extra_build_args)
    if COVERAGE:
        build_args += [*COVERAGE_BUILD_ARGS, COVERAGE_EXCLUSIONS]

    if repo_path(WAIVERS).is_file():
        build_args.append(WAIVERS)

    # Tests with the same build settings share one model under build/models. A later build of it
    # under the lock finds Verilator's output up to date and costs a second or two.
    if shared:
        settings = (toplevel, build_args, source_files, parameters, defines, timescale, waves, ports_only, opt_fast)
        digest = hashlib.sha1(repr(settings).encode()).hexdigest()[:12]
        build_path = _check_build_dir(f"build/models/{toplevel}_{digest}")
    build_path.mkdir(parents=True, exist_ok=True)

    if ports_only:
        # rewritten only on a change, so that an unchanged design skips Verilator and make
        visible = build_path / "ports_only.vlt"
        text = f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n'
        if not visible.is_file() or visible.read_text() != text:
            visible.write_text(text)
        build_args.append(str(visible))

    # many builds share the Verilator runtime objects, so a compiler cache pays off
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(REPO_ROOT / "build/ccache"))

    if ports_only or jobs is not None or opt_fast is not None:
        runner = _TunedVerilator(ports_only, jobs or build_jobs(), opt_fast)
    else:
        runner = get_runner("verilator")
    with open(build_path.parent / f"{build_path.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            runner.build(
                sources=source_files,
                hdl_toplevel=toplevel,
                build_args=build_args,
                parameters=dict(parameters or {}),
                defines=dict(defines or {}),
                build_dir=build_path,
                cwd=REPO_ROOT,
                timescale=tuple(timescale),
                waves=waves,
                always=True,
            )
        except (SystemExit, RuntimeError) as error:
            raise BuildFailure(f"{toplevel}: build failed ({error})") from None
    return build_path


def run_sim(
    toplevel: str,
    test_module: str,
    build_dir: str,
    sources: list[str] = (),
    filelists: list[str] = (),
    parameters: dict | None = None,
    defines: dict | None = None,
    extra_build_args: list[str] = (),
    plusargs: list[str] = (),
    seed: int = 1,
    timescale=("1ns", "1ps"),
    test_dir: str | None = None,
    waves: bool = False,
    common_list: bool = True,
    build: bool = True,
    run_dir: str | None = None,
) -> None:
    # the cocotb module sits beside the pytest file that calls us
    if test_dir is None:
        module_dir = Path(inspect.stack()[1].filename).resolve().parent
    else:
        module_dir = repo_path(test_dir)

    if build:
        build_path = build_sim(
            toplevel,
            build_dir,
            sources=sources,
            filelists=filelists,
            parameters=parameters,
            defines=defines,
            extra_build_args=extra_build_args,
            timescale=timescale,
            waves=waves,
            common_list=common_list,
            shared=True,
        )
    else:
        build_path = _check_build_dir(build_dir)
    if not (build_path / toplevel).is_file():
        raise BuildFailure(f"{toplevel}: no simulator in {build_path.relative_to(REPO_ROOT)}")

    # a run from a shared build keeps its results in its own directory
    run_path = _check_build_dir(build_dir if run_dir is None else run_dir)
    run_path.mkdir(parents=True, exist_ok=True)
    results = run_path / "results.xml"
    if results.exists():
        results.unlink()
    log = run_path / "sim.log"

    # the runner hands its own sys.path to the simulator as PYTHONPATH
    runner = get_runner("verilator")
    added = [str(module_dir), str(REPO_ROOT / "dv")]
    sys.path[:0] = added
    exit_code = 0
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            seed=seed,
            plusargs=[
                "+verilator+rand+reset+2",
                f"+verilator+seed+{seed}",
                *plusargs,
                *coverage_plusargs(test_module),
            ],
            build_dir=build_path,
            test_dir=run_path,
            results_xml=str(results),
            waves=waves,
            log_file=str(log),
        )
    except SystemExit as exit_status:
        exit_code = exit_status.code if isinstance(exit_status.code, int) else 1
    except RuntimeError as error:
        exit_code = str(error)
    finally:
        del sys.path[: len(added)]

    try:
        tests, failed = _read_results(results)
        if failed:
            raise SimFailure(f"{test_module}: {len(failed)} of {tests} failed: {', '.join(failed)}")
        if exit_code:
            raise SimFailure(f"{test_module}: simulator failed ({exit_code})")
        if tests == 0:
            raise SimFailure(f"{test_module}: no cocotb test ran")
    except SimFailure:
        # the simulator log goes to a file, so pytest shows it with the failure
        if log.is_file():
            print(log.read_text(errors="replace"))
        raise
