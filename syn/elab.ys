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

# Split each reset synchronizer into its stages, so that a flop reset from an early stage is
# told apart from one reset by the domain's reset. The last stage is the stage that takes
# another stage's output and passes its own to none.
splitcells c:*_reset_sync.*
splitnets w:*_reset_sync.*
opt_clean
select -set apb_stages c:*u_apb_reset_sync.*
select -set core_stages c:*u_core_reset_sync.*
select -set apb_early @apb_stages %x:+[D] w:* %i %ci:+[Q] @apb_stages %i
select -set core_early @core_stages %x:+[D] w:* %i %ci:+[Q] @core_stages %i
select -set apb_last @apb_stages @apb_early %d @apb_early %co:+[Q] w:* %i %co:+[D] %i
select -set core_last @core_stages @core_early %d @core_early %co:+[Q] w:* %i %co:+[D] %i
select -assert-count 1 @apb_last
select -assert-count 1 @core_last
select -set apb_last_q @apb_last %co:+[Q] w:* %i
select -set core_last_q @core_last %co:+[Q] w:* %i
select -assert-count 1 @apb_last_q
select -assert-count 1 @core_last_q

# Every other flop of a domain with a reset takes it from the last stage, and an earlier
# stage feeds only the next stage
select -set pclk_flops w:pclk %co:+[CLK] c:* %i @apb_stages %d
select -set clk_flops w:clk %co:+[CLK] c:* %i @core_stages %d
select -assert-min 1 @apb_early
select -assert-min 1 @core_early
select -assert-min 1 @pclk_flops %x:+[ARST,ALOAD,SET,CLR] w:* %i
select -assert-min 1 @clk_flops %x:+[ARST,ALOAD,SET,CLR] w:* %i
select -assert-none @pclk_flops %x:+[ARST,ALOAD,SET,CLR] w:* %i @apb_last_q %d
select -assert-none @clk_flops %x:+[ARST,ALOAD,SET,CLR] w:* %i @core_last_q %d
select -assert-none @apb_early %co:+[Q] w:* %i %co c:* %i @apb_stages %d
select -assert-none @core_early %co:+[Q] w:* %i %co c:* %i @core_stages %d
select -assert-none @apb_early %co:+[Q] w:* %i x:* %i
select -assert-none @core_early %co:+[Q] w:* %i x:* %i
