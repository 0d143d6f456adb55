# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net, and
# the reset of each clock domain
read_slang -f rtl/sfr_top.f --top sfr_top
hierarchy -check -top sfr_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Resets of the two clock domains: each raw reset port reaches only its own synchronizer, and
# every flop of a domain with a reset takes its own domain's synchronized reset. Of the APB
# domain, only the payload registers go without a reset.
select -assert-count 1 c:*u_apb_reset_sync* w:pclk %co:+[CLK] %i
select -assert-count 1 c:*u_core_reset_sync* w:clk %co:+[CLK] %i
select -assert-none w:presetn %co c:* %i c:*u_apb_reset_sync* %d
select -assert-none w:rst_n %co c:* %i c:*u_core_reset_sync* %d
select -set apb_reset c:*u_apb_reset_sync* %co:+[Q] w:* %i
select -set core_reset c:*u_core_reset_sync* %co:+[Q] w:* %i
select -set pclk_flops w:pclk %co:+[CLK] c:* %i c:*reset_sync* %d
select -set clk_flops w:clk %co:+[CLK] c:* %i c:*reset_sync* %d
select -assert-none @pclk_flops %x:+[ARST,ALOAD,SET,CLR] w:* %i @apb_reset %d
select -assert-none @clk_flops %x:+[ARST,ALOAD,SET,CLR] w:* %i @core_reset %d
select -assert-none @apb_reset %co:+[ARST,ALOAD,SET,CLR] c:* %i @pclk_flops %d
select -assert-none @core_reset %co:+[ARST,ALOAD,SET,CLR] c:* %i @clk_flops %d
select -assert-none @pclk_flops t:$dff t:$dffe %u %i c:*payload* %d
