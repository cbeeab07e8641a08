# Corner-turn buffer ownership is exclusive.
#   prove   whole corner turn, buffer macros with free read data, PDR (unbounded)

[tasks]
prove

[options]
prove: mode prove
timeout 300

[engines]
prove: abc pdr

[script]
read_slang --top bba_formal_ownership bba_pkg.sv bba_corner_pkg.sv bba_ram_sp.sv fakeram7_256x256.sv bba_corner_state.sv bba_corner_writer.sv bba_corner_exponents.sv bba_corner_reader.sv bba_corner_turn.sv bba_formal_ownership.sv
prep -top bba_formal_ownership
setundef -undriven -anyseq

[files]
../rtl/bba_pkg.sv
../rtl/corner/bba_corner_pkg.sv
../rtl/common/bba_ram_sp.sv
fakeram7_256x256.sv
../rtl/corner/bba_corner_state.sv
../rtl/corner/bba_corner_writer.sv
../rtl/corner/bba_corner_exponents.sv
../rtl/corner/bba_corner_reader.sv
../rtl/corner/bba_corner_turn.sv
bba_formal_ownership.sv
