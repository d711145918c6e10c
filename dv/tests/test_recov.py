"""Sequencing unit: descriptor queue, tags, gate pairing, arming and flush report."""

import simrun


def test_recov():
    sources = simrun.read_filelist("rtl/jh_rdc.f") + [str(simrun.ROOT / "dv/tb/recov/tb_recov.sv")]
    binary = simrun.build("recov", "tb_recov", sources)
    simrun.run(binary)
