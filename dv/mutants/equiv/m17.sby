# m17: format_seen_q resets to 1 in place of 0. The flag is read only while format_busy_q is set, and every
# transition that sets format_busy_q also clears it, so the reset value cannot reach an output. A sequential
# proof by k-induction of the miter of both modules, every register but format_seen_q exposed and compared.
# Reset is asserted in the first cycle, where both sides are also assumed equal (the exception entries have no reset).
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/common/hsw_pkg.sv rtl/regs/hsw_stats.sv rtl/regs/hsw_exc_queue.sv rtl/regs/hsw_regs.sv --top hsw_regs
hierarchy -top hsw_regs
proc
flatten
rename hsw_regs gold
design -stash gold_design

read_slang -D SYNTHESIS -I gate/rtl/common gate/rtl/common/hsw_pkg.sv gate/rtl/regs/hsw_stats.sv gate/rtl/regs/hsw_exc_queue.sv gate/rtl/regs/hsw_regs.sv --top hsw_regs
hierarchy -top hsw_regs
proc
flatten
rename hsw_regs gate
design -stash gate_design

read_slang --empty-blackboxes rtl/common/hsw_pkg.sv m17_miter.sv --top m17_top
select -assert-none m17_miter
design -stash top_design

design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
memory
expose -dff gold gate %u w:format_seen_q %d
select -assert-count 1 gold/w:format_seen_q
select -assert-count 0 gold/o:format_seen_q
async2sync
# Undefined values become 0 alike on both sides
setundef -zero gold gate
miter -equiv -flatten gold gate m17_miter
design -copy-from top_design -as m17_top m17_top
hierarchy -check -top m17_top
flatten
select -assert-min 1 m17_top/t:$check m17_top/t:$assert %u

[files]
rtl
gate
m17_miter.sv
