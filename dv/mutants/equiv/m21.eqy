# m21: room_challenger with > in place of >=. At count == capacity both arms give zero, so the mutant is
# equivalent. The RAM and FIFO wrappers are identical on both sides and are left as black boxes.
[gold]
read_slang --blackboxed-module hsw_ram_1r1w --blackboxed-module hsw_fifo -I rtl/common rtl/common/hsw_pkg.sv rtl/common/hsw_fifo.sv rtl/common/hsw_ram_1r1w.sv rtl/sb/hsw_victim_mul.sv rtl/sb/hsw_victim_select.sv --top hsw_victim_select
prep -top hsw_victim_select

[gate]
read_slang --blackboxed-module hsw_ram_1r1w --blackboxed-module hsw_fifo -I gate/rtl/common gate/rtl/common/hsw_pkg.sv gate/rtl/common/hsw_fifo.sv gate/rtl/common/hsw_ram_1r1w.sv gate/rtl/sb/hsw_victim_mul.sv gate/rtl/sb/hsw_victim_select.sv --top hsw_victim_select
prep -top hsw_victim_select

[strategy sat]
use sat
depth 5
