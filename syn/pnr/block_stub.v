// Placeholder top of a block, replaced in block.tcl
module `SFR_PNR_BLOCK;
endmodule
