[tasks]
heads3
heads2
heads3_shared
heads2_shared
cover

[options]
heads3: mode prove
heads3: depth 4
heads2: mode prove
heads2: depth 4
heads3_shared: mode prove
heads3_shared: depth 4
heads2_shared: mode prove
heads2_shared: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
heads3: read_slang --top sfr_sched_dwrr_formal -G NUM_HEADS=3 -G CHARGE_MIN=3 -G COUNT_FROM_READY=0 -G START_RULE=0 sfr_pkg.sv sfr_sched_dwrr.sv sfr_sched_dwrr_formal.sv
heads2: read_slang --top sfr_sched_dwrr_formal -G NUM_HEADS=2 -G CHARGE_MIN=3 -G COUNT_FROM_READY=0 sfr_pkg.sv sfr_sched_dwrr.sv sfr_sched_dwrr_formal.sv
heads3_shared: read_slang --top sfr_sched_dwrr_formal -G NUM_HEADS=3 -G SHARED_CHARGE=1 -G START_RULE=0 sfr_pkg.sv sfr_sched_dwrr.sv sfr_sched_dwrr_formal.sv
heads2_shared: read_slang --top sfr_sched_dwrr_formal -G NUM_HEADS=2 -G SHARED_CHARGE=1 sfr_pkg.sv sfr_sched_dwrr.sv sfr_sched_dwrr_formal.sv
cover: read_slang --top sfr_sched_dwrr_formal -G NUM_HEADS=3 -G SHARED_CHARGE=1 -G START_RULE=0 sfr_pkg.sv sfr_sched_dwrr.sv sfr_sched_dwrr_formal.sv
prep -top sfr_sched_dwrr_formal

[files]
../../rtl/sfr_pkg.sv
../../rtl/sched/sfr_sched_dwrr.sv
sfr_sched_dwrr_formal.sv
