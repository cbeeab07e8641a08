rtl/corner/bba_corner_pkg.sv
rtl/corner/bba_corner_state.sv
rtl/corner/bba_corner_writer.sv
rtl/corner/bba_corner_exponents.sv
rtl/corner/bba_corner_reader.sv
rtl/corner/bba_corner_turn.sv
