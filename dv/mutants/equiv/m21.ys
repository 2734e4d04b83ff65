# m21: room_challenger compares with > in place of >=. At count == capacity the subtraction gives zero as well, so
# the mutant is equivalent. The RAM and FIFO instances are cut into ports on both sides, so their outputs are shared
# inputs and their inputs are compared. equiv_make pairs every register and net by name, equiv_simple proves the
# pairs over two cycles and equiv_induct proves the rest by induction from a common state. The reset values sit in
# the next-state logic after async2sync, so both sides leave reset in that common state.

read_slang -D SYNTHESIS --blackboxed-module hsw_ram_1r1w --blackboxed-module hsw_fifo -I rtl/common rtl/common/hsw_pkg.sv rtl/common/hsw_fifo.sv rtl/common/hsw_ram_1r1w.sv rtl/sb/hsw_victim_mul.sv rtl/sb/hsw_victim_lists.sv rtl/sb/hsw_victim_score.sv rtl/sb/hsw_victim_select.sv --top hsw_victim_select
hierarchy -top hsw_victim_select
proc
flatten
memory -nomap
select -assert-none hsw_victim_select/t:$mem*
async2sync
opt_clean
expose -evert hsw_victim_select
rename hsw_victim_select gold
design -stash gold_design

read_slang -D SYNTHESIS --blackboxed-module hsw_ram_1r1w --blackboxed-module hsw_fifo -I gate/rtl/common gate/rtl/common/hsw_pkg.sv gate/rtl/common/hsw_fifo.sv gate/rtl/common/hsw_ram_1r1w.sv gate/rtl/sb/hsw_victim_mul.sv gate/rtl/sb/hsw_victim_lists.sv gate/rtl/sb/hsw_victim_score.sv gate/rtl/sb/hsw_victim_select.sv --top hsw_victim_select
hierarchy -top hsw_victim_select
proc
flatten
memory -nomap
select -assert-none hsw_victim_select/t:$mem*
async2sync
opt_clean
expose -evert hsw_victim_select
rename hsw_victim_select gate
design -stash gate_design

design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate

# Nothing hierarchical may be left
select -assert-none gold/c:* gold/t:$* %d
select -assert-none gate/c:* gate/t:$* %d
# Undefined values become 0 alike on both sides
setundef -zero gold gate

equiv_make gold gate m21_equiv
hierarchy -top m21_equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
