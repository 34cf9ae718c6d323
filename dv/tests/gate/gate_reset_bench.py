"""Control outputs of a netlist after a reset from unknown state."""

import json
import os
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

RESET_CYCLES = 8
CHECK_CYCLES = 64

# Handshake, response and interrupt outputs, by the end of their name
CONTROL = re.compile(r"(valid|ready|resp|irq|interrupt)$")


def known(value):
    return all(bit in "01" for bit in str(value))


def port_lists():
    """Control outputs, data outputs by their valid, and inputs other than clock and reset.

    An output is data when it shares the prefix of an output valid (m_axi_awaddr
    with m_axi_awvalid) and is not a handshake or response itself. Every other
    output, status vectors and pulses included, is control.
    """
    ports = json.loads(open(os.environ["MDO_GATE_PORTS"]).read())
    outputs = [port["name"] for port in ports if port["direction"] == "output"]
    inputs = [port for port in ports if port["direction"] == "input" and port["name"] not in ("clk", "rst_n")]
    valids = [name for name in outputs if name.endswith("valid")]
    control = []
    qualified = {}
    for name in outputs:
        owners = [valid for valid in valids if name.startswith(valid[: -len("valid")])]
        if owners and not CONTROL.search(name):
            qualified[name] = max(owners, key=len)
        else:
            control.append(name)
    return control, qualified, inputs


@cocotb.test()
async def reset_from_unknown(dut):
    """Hold reset from time 0 with every input idle, release it, and check the control outputs."""
    control, qualified, inputs = port_lists()
    assert control, "the netlist has no control outputs to check"
    dut._log.info("%d control outputs, %d data outputs behind a valid", len(control), len(qualified))

    # Drive reset and idle inputs from time 0
    dut.rst_n.value = 0
    for port in inputs:
        getattr(dut, port["name"]).value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    failures = []

    async def check(cycles, phase):
        for cycle in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in control:
                value = getattr(dut, name).value
                if not known(value):
                    failures.append(f"{phase} cycle {cycle}: {name} = {value}")
            for name, valid in qualified.items():
                if str(getattr(dut, valid).value) == "1" and not known(getattr(dut, name).value):
                    failures.append(f"{phase} cycle {cycle}: {name} unknown while {valid} is high")

    # Check through reset and after its release
    await ClockCycles(dut.clk, 2)
    await check(RESET_CYCLES - 2, "in reset")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut._log.info("reset released")
    await check(CHECK_CYCLES, "after reset")

    for line in failures[:40]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} unknown control values, first: {failures[0]}"
    dut._log.info("every control output known for %d cycles after reset", CHECK_CYCLES)
