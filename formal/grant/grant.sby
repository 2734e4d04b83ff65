[tasks]
levels
covers

[options]
levels: mode prove
levels: depth 8
covers: mode cover
covers: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . hsw_pkg.sv hsw_fifo.sv hsw_ram_1r1w.sv hsw_sb_free_pool.sv hsw_sb_erase.sv hsw_sb_table.sv hsw_sb_barrier.sv hsw_sb_bbt.sv hsw_sb_state.sv hsw_sb_return.sv hsw_sb_manager.sv hsw_grant_proof.sv --top hsw_grant_proof
hierarchy -top hsw_grant_proof
prep -top hsw_grant_proof
levels: chformal -cover -remove
covers: chformal -assert -remove

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/common/hsw_fifo.sv
../../rtl/common/hsw_ram_1r1w.sv
../../rtl/sb/hsw_sb_free_pool.sv
../../rtl/sb/hsw_sb_erase.sv
../../rtl/sb/hsw_sb_table.sv
../../rtl/sb/hsw_sb_barrier.sv
../../rtl/sb/hsw_sb_bbt.sv
../../rtl/sb/hsw_sb_state.sv
../../rtl/sb/hsw_sb_return.sv
../../rtl/sb/hsw_sb_manager.sv
hsw_grant_proof.sv
