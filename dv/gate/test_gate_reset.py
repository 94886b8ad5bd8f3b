import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from qdc_tb.env import CLK_PERIOD_PS, PCLK_PERIOD_PS

INPUTS = (
    "s_axi_awid", "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize", "s_axi_awburst", "s_axi_awuser", "s_axi_awvalid",
    "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast", "s_axi_wvalid", "s_axi_bready",
    "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst", "s_axi_aruser", "s_axi_arvalid",
    "s_axi_rready",
    "s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata", "s_apb_pstrb", "s_apb_pprot",
    "phy_rddata_valid", "phy_rddata",
)
CONTROL_OUTPUTS = (
    "s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
    "rd_part_ready", "wr_part_ready",
    "phy_cmd_valid", "phy_wrdata_valid",
    "s_apb_pready", "s_apb_pslverr",
    "irq",
)
# The response fields are payload, so they must be known only while their channel's valid is high (RLAST comes
# from an unreset register).
PAYLOAD_OUTPUTS = {
    "s_axi_rlast": "s_axi_rvalid",
    "s_axi_rid": "s_axi_rvalid",
    "s_axi_rresp": "s_axi_rvalid",
    "s_axi_bid": "s_axi_bvalid",
    "s_axi_bresp": "s_axi_bvalid",
}
RESET_PCLK_CYCLES = 8
CHECK_CYCLES = 200


def known(dut, name):
    return not set(str(getattr(dut, name).value)) - set("01")


def unknown_outputs(dut):
    names = [name for name in CONTROL_OUTPUTS if not known(dut, name)]
    names += [name for name, valid in PAYLOAD_OUTPUTS.items()
              if str(getattr(dut, valid).value) == "1" and not known(dut, name)]
    return {name: str(getattr(dut, name).value) for name in names}


@cocotb.test()
async def test_reset_outputs_known(dut):
    # Every flop starts at X in the simulator. Only the inputs are known.
    dut.rst_ni.value = 0
    dut.prst_ni.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.phy_ready.value = 1
    cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start(start_high=False))
    cocotb.start_soon(Clock(dut.pclk, PCLK_PERIOD_PS, unit="ps").start(start_high=False))

    # RESET
    for _ in range(RESET_PCLK_CYCLES):
        await RisingEdge(dut.pclk)
    dut.prst_ni.value = 1
    await RisingEdge(dut.clk)
    dut.rst_ni.value = 1

    # OUTPUTS AFTER RESET
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        assert not unknown, f"cycle {cycle} after reset: outputs not known: {unknown}"
