from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD_ROOT = REPO / "build" / "unit_port"


def sources(extra=()):
    files = [REPO / "rtl" / "dcf_pkg.sv"]
    for name in ("common.f", "port.f"):
        lines = (REPO / "rtl" / name).read_text().splitlines()
        files += [REPO / line.strip() for line in lines if line.strip()]
    return files + [Path(__file__).with_name(name) for name in extra]


def run(top, test_module, build_name, parameters, expected_tests, extra=(), seed=3):
    build_dir = BUILD_ROOT / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=sources(extra),
        hdl_toplevel=top,
        parameters=parameters,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            str(REPO / "rtl" / "lint" / "verilator.vlt"),
        ],
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=top,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
    )
    num_tests, num_failed = get_results(results)
    assert num_tests == expected_tests, f"{num_tests} cocotb tests ran for {build_name}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed for {build_name}"
