`verilator_config
// Head tags keep the full build's two bits, and a tag is always below NUM_HEADS, so in the
// two-head build indexing a two-entry vector by a tag drops a bit that is always zero
lint_off -rule WIDTHTRUNC -file "*rtl/*" -match "Bit extraction of var*requires 1 bit index, not 2 bits*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cube/sfr_cube_reader.sv" -match "Bits of signal are not used: 'end_head_s4'*"
