rtl/trk/control/bba_trk_control_pkg.sv
rtl/trk/control/bba_trk_control_channels.sv
rtl/trk/control/bba_trk_control_config.sv
rtl/trk/control/bba_trk_control_status.sv
rtl/trk/control/bba_trk_control_commands.sv
rtl/trk/control/bba_trk_control.sv
