"""Recovery unit: descriptor queue, tags, gate pairing, arming, aborts, flush report and combining."""

import simrun


def test_recov():
    root = simrun.ROOT
    sources = [str(root / "rtl" / name) for name in ("jh_pkg.sv", "jh_recov_combine.sv", "jh_recov_abort.sv",
                                                    "jh_recov_flush.sv", "jh_recov.sv")]
    sources.append(str(root / "dv/tb/recov/tb_recov.sv"))
    binary = simrun.build("recov", "tb_recov", sources)
    simrun.run(binary)
