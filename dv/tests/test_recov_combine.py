"""Recovery unit: which held slot a combining read joins or releases, and the held flag of a
merged retry whose slot is released before its result, and of a clean read whose slot number a
later sector holds."""

import simrun

SOURCES = ["jh_pkg.sv", "jh_recov_combine.sv", "jh_recov_abort.sv", "jh_recov_flush.sv",
           "jh_recov.sv"]


def test_recov_combine_by_sector():
    sources = [str(simrun.ROOT / "rtl" / name) for name in SOURCES]
    sources.append(str(simrun.ROOT / "dv/tb/recov/tb_recov_combine.sv"))
    print("[recov_combine] join and release by sector, held flags of released retries", flush=True)
    binary = simrun.build("recov_combine", "tb_recov_combine", sources)
    output = simrun.run(binary)
    assert ", 0 failed" in output
