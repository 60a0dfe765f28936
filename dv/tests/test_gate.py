"""Gate-level tests of the synthesized top."""

import resource
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from mch_tb.env import CLOCK_NS
from mch_tb.phy_fields import CMD_W, SLOTS_PER_CYCLE
import test_top

RESET_CYCLES = 8
CMD_CODE_W = 4
PROGRESS_CYCLES = 100


def control_outputs(dut):
    """Every control output of the top as (name, bit string)."""
    values = {
        "mc_host_credit_o": dut.mc_host_credit_o,
        "mc_host_rsp_data_valid_o": dut.mc_host_rsp_data_valid_o,
        "mc_host_rsp_nodata_valid_o": dut.mc_host_rsp_nodata_valid_o,
        "apb_pready_o": dut.apb_pready_o,
        "apb_pslverr_o": dut.apb_pslverr_o,
        "mc_cpu_irq_o": dut.mc_cpu_irq_o,
        "mc_phy_wrdata_en_o": dut.mc_phy_wrdata_en_o,
    }
    found = [(name, str(handle.value)) for name, handle in values.items()]

    # A slot has no valid bit, so its command code stands for one (NOP is 0)
    cmd = str(dut.mc_phy_cmd_o.value)
    slots = len(cmd) // CMD_W
    for slot in range(slots):
        top = len(cmd) - slot * CMD_W
        found.append((f"mc_phy_cmd_o slot {slot} cmd", cmd[top - CMD_W:top - CMD_W + CMD_CODE_W]))
    assert slots % SLOTS_PER_CYCLE == 0, f"{len(cmd)} command bits is no whole number of cycles"
    return found


def unknown(found):
    return [f"{name}={bits}" for name, bits in found if any(bit not in "01" for bit in bits)]


def drive_inputs_idle(dut):
    dut.host_mc_req_valid_i.value = 0
    dut.host_mc_req_i.value = 0
    dut.host_mc_req_data_i.value = 0
    dut.host_mc_req_byte_en_i.value = 0
    dut.host_mc_rsp_data_ready_i.value = 0
    dut.host_mc_rsp_nodata_ready_i.value = 0
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 0
    dut.apb_paddr_i.value = 0
    dut.apb_pwdata_i.value = 0
    dut.phy_mc_rddata_i.value = 0
    dut.phy_mc_rddata_valid_i.value = 0
    dut.phy_mc_alert_n_i.value = (1 << len(dut.phy_mc_alert_n_i)) - 1
    dut.phy_mc_init_complete_i.value = 0


@cocotb.test()
async def test_reset_from_x(dut):
    """The netlist starts with every register at X and leaves reset with
    every control output known in its first cycle."""
    drive_inputs_idle(dut)
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    await ReadOnly()
    before = unknown(control_outputs(dut))
    assert before, "no control output is X before reset, so the run did not start from X"
    dut._log.info(f"{len(before)} control outputs unknown before reset")

    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    await Timer(CLOCK_NS / 10, unit="ns")
    dut.rst_n.value = 1

    # First cycle after reset
    await RisingEdge(dut.clk)
    await ReadOnly()
    after = unknown(control_outputs(dut))
    assert not after, "unknown after reset: " + ", ".join(after)


async def log_progress(dut):
    """Logs the cycle reached, the wall and CPU time and the peak memory of
    the run every PROGRESS_CYCLES cycles, so that the end of a long run can
    be foreseen. The CPU time is that of the whole simulator process."""
    wall_start = time.monotonic()
    cpu_start = time.process_time()
    while True:
        await Timer(PROGRESS_CYCLES * CLOCK_NS, unit="ns")
        cycle = round(get_sim_time(unit="ns") / CLOCK_NS)
        wall = time.monotonic() - wall_start
        cpu = time.process_time() - cpu_start
        peak_mb = resource.getrusage(resource.RUSAGE_SELF).ru_maxrss // 1024
        dut._log.info(f"PROGRESS cycle {cycle}, wall {wall:.0f} s, CPU {cpu:.0f} s, peak {peak_mb} MB")


@cocotb.test()
async def test_stuck_chip_correction(dut):
    """The top-level stuck-chip case, unchanged, with the progress log beside it."""
    cocotb.start_soon(log_progress(dut))
    await test_top.test_stuck_chip_correction.func(dut)
