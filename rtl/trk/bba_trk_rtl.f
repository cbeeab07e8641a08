rtl/bba_pkg.sv
rtl/trk/bba_trk_pkg.sv
rtl/common/bba_apb_pkg.sv
rtl/common/bba_reset_sync.sv
rtl/common/bba_ram_sp.sv
rtl/common/bba_ram_2p.sv
rtl/common/bba_ram_fifo.sv
rtl/common/bba_fifo.sv
rtl/ingress/bba_sine_table.sv
rtl/ingress/bba_mixer.sv
-f rtl/trk/ingress/ingress.f
-f rtl/trk/code/code.f
-f rtl/trk/channel/channel.f
-f rtl/trk/corr/corr.f
-f rtl/trk/loop/loop.f
-f rtl/trk/record/record.f
-f rtl/trk/control/control.f
rtl/trk/bba_trk_top.sv
