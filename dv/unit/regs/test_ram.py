"""Unit test of the RAM wrapper against a dictionary model, in both the flop and the macro build."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

SEED = int(os.environ.get("QDC_SEED", "1"))


@cocotb.test()
async def ram_random(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    full = (1 << width) - 1
    rng = random.Random(SEED)
    Clock(dut.clk_i, 3080, unit="ps").start()
    dut.wr_en_i.value = 0
    dut.rd_en_i.value = 0
    dut.wr_addr_i.value = 0
    dut.rd_addr_i.value = 0
    dut.wr_data_i.value = 0
    dut.wr_mask_i.value = 0
    await ClockCycles(dut.clk_i, 2)

    # Fill every word so later reads are defined
    memory = {}
    for addr in range(depth):
        value = rng.getrandbits(width)
        dut.wr_en_i.value = 1
        dut.wr_addr_i.value = addr
        dut.wr_data_i.value = value
        dut.wr_mask_i.value = full
        memory[addr] = value
        await RisingEdge(dut.clk_i)
    dut.wr_en_i.value = 0

    held = None
    for _ in range(3000):
        write = rng.random() < 0.6
        read = rng.random() < 0.6
        wr_addr = rng.randrange(depth)
        rd_addr = wr_addr if rng.random() < 0.2 else rng.randrange(depth)
        data = rng.getrandbits(width)
        mask = rng.choice((full, 0, rng.getrandbits(width)))
        dut.wr_en_i.value = int(write)
        dut.wr_addr_i.value = wr_addr
        dut.wr_data_i.value = data
        dut.wr_mask_i.value = mask
        dut.rd_en_i.value = int(read)
        dut.rd_addr_i.value = rd_addr
        expected = memory[rd_addr] if read else held
        if write:
            memory[wr_addr] = (memory[wr_addr] & ~mask) | (data & mask)
        await RisingEdge(dut.clk_i)
        held = expected
        dut.wr_en_i.value = 0
        dut.rd_en_i.value = 0
        await cocotb.triggers.ReadOnly()
        if held is not None:
            got = int(dut.rd_data_o.value)
            assert got == held, f"read data 0x{got:x}, expected 0x{held:x}"
        await cocotb.triggers.NextTimeStep()


def test_ram_unit():
    from cocotb_tools.runner import get_results, get_runner

    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    from unit_bench import BUILD_ROOT, COVERAGE, COVERAGE_ARGS, coverage_plusargs

    root = Path(__file__).resolve().parents[3]
    build_root = BUILD_ROOT
    builds = [
        ("flops_64x512", {}, {"DEPTH": 64, "WIDTH": 512}),
        ("macro_64x512", {"QDC_ASAP7": 1}, {"DEPTH": 64, "WIDTH": 512}),
        ("macro_128x100", {"QDC_ASAP7": 1}, {"DEPTH": 128, "WIDTH": 100}),
        ("macro_32x480", {"QDC_ASAP7": 1}, {"DEPTH": 32, "WIDTH": 480}),
        ("flops_16x8", {"QDC_ASAP7": 1}, {"DEPTH": 16, "WIDTH": 8}),
    ]
    failures = []
    for name, defines, parameters in builds:
        rtl = Path(os.environ.get("QDC_RTL_DIR", root / "rtl"))
        sources = [rtl / "qdc_ram_1r1w.sv"]
        if defines:
            sources.append(rtl / "asap7" / "fakeregfile_64x64.sv")
        runner = get_runner("verilator")
        build_dir = build_root / ("ram_" + name)
        runner.build(
            sources=sources,
            hdl_toplevel="qdc_ram_1r1w",
            build_dir=build_dir,
            defines=defines,
            parameters=parameters,
            build_args=["--assert", "--public-flat-rw"] + (COVERAGE_ARGS if COVERAGE else []),
            timescale=("1ns", "1ps"),
        )
        results = runner.test(
            test_module="test_ram",
            hdl_toplevel="qdc_ram_1r1w",
            build_dir=build_dir,
            test_dir=Path(__file__).resolve().parent,
            extra_env={"QDC_SEED": str(SEED)},
            results_xml=str(build_dir / "results.xml"),
            plusargs=coverage_plusargs(build_dir / "results.xml"),
        )
        total, failed = get_results(results)
        if failed:
            failures.append(f"{name}: {failed} of {total} failed")
    assert not failures, "; ".join(failures)
