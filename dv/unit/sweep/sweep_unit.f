rtl/bba_pkg.sv
-f rtl/models/models.f
-f rtl/common/common.f
-f rtl/detector/detector.f
-f rtl/common/common_sim.f
-f rtl/detector/detector_sim.f
dv/unit/sweep/bba_sweep_harness.sv
