rtl/detector/bba_detector_checker.sv
rtl/detector/bba_nc_accum_checker.sv
rtl/detector/bba_nc_map_checker.sv
rtl/detector/bba_detector_sweep_checker.sv
rtl/detector/bba_detector_bind.sv
