# m31: the credit balance clamps with >= in place of >. At balance_sum == credit_limit both versions store credit_limit,
# so the mutant is equivalent. The meter has no RAMs or FIFOs. equiv_make pairs every register and net by name, equiv_simple
# proves the pairs over two cycles and equiv_induct proves the rest by induction from a common state. The reset
# values sit in the next-state logic after async2sync, so both sides leave reset in that common state.

read_slang -D SYNTHESIS -I rtl/common rtl/common/hsw_pkg.sv rtl/wm/hsw_wm_meter.sv --top hsw_wm_meter
hierarchy -top hsw_wm_meter
proc
flatten
async2sync
opt_clean
expose -evert hsw_wm_meter
rename hsw_wm_meter gold
design -stash gold_design

read_slang -D SYNTHESIS -I gate/rtl/common gate/rtl/common/hsw_pkg.sv gate/rtl/wm/hsw_wm_meter.sv --top hsw_wm_meter
hierarchy -top hsw_wm_meter
proc
flatten
async2sync
opt_clean
expose -evert hsw_wm_meter
rename hsw_wm_meter gate
design -stash gate_design

design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate

# Nothing hierarchical may be left
select -assert-none gold/c:* gold/t:$* %d
select -assert-none gate/c:* gate/t:$* %d
# Undefined values become 0 alike on both sides
setundef -zero gold gate

equiv_make gold gate m31_equiv
hierarchy -top m31_equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
