rtl/detector/bba_detector_pkg.sv
rtl/detector/bba_detector_drop.sv
rtl/detector/bba_power.sv
rtl/detector/bba_nc_accum.sv
rtl/detector/bba_nc_map.sv
rtl/detector/bba_detector_scan.sv
rtl/detector/bba_detector_threshold.sv
rtl/detector/bba_detector_sweep.sv
rtl/detector/bba_detector_report.sv
rtl/detector/bba_detector.sv
