rtl/im/control/bba_im_control_pkg.sv
rtl/im/control/bba_im_control_staging.sv
rtl/im/control/bba_im_control_banks.sv
rtl/im/control/bba_im_control_status.sv
rtl/im/control/bba_im_control.sv
