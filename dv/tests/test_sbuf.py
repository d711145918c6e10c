"""Sector buffer tests: entry and LLR round trips and SECDED error handling."""

import pytest

import simrun

SOURCES = ["rtl/jh_pkg.sv", "rtl/jh_ram_sp.sv", "rtl/jh_sbuf_entry.sv", "rtl/jh_sbuf_llr.sv",
           "rtl/jh_sbuf.sv", "dv/tb/sbuf/tb_sbuf.sv"]


@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_round_trips_and_secded(build):
    sources = [str(simrun.ROOT / name) for name in SOURCES]
    print(f"[sbuf] build {build}: entry and LLR round trips, SECDED single and double",
          flush=True)
    binary = simrun.build(f"sbuf_{build}", "tb_sbuf", sources, parameters={"BUILD": build})
    output = simrun.run(binary, seed=build + 3)
    assert "[tb_sbuf] LLR round trips" in output
