[tasks]
bounded
induction
reach

[options]
bounded: mode bmc
bounded: depth 80
induction: mode prove
induction: depth 4
reach: mode bmc
reach: depth 80
reach: expect fail

[engines]
bounded: abc bmc3
induction: smtbmc yices
reach: abc bmc3

[script]
bounded: read_slang -D SYNTHESIS -I . hsw_pkg.sv hsw_valid_pkg.sv hsw_fifo.sv hsw_ram_1r1w.sv hsw_valid_dram.sv hsw_valid_chunks.sv hsw_valid_victim.sv hsw_valid_sweep.sv hsw_valid_bitmap.sv hsw_valid_tracker.sv hsw_victim_mul.sv hsw_victim_lists.sv hsw_victim_score.sv hsw_victim_select.sv hsw_events_proof.sv --top hsw_events_proof
induction: read_slang -D SYNTHESIS -I . hsw_pkg.sv hsw_valid_pkg.sv hsw_fifo.sv hsw_ram_1r1w.sv hsw_valid_dram.sv hsw_valid_chunks.sv hsw_valid_victim.sv hsw_valid_sweep.sv hsw_valid_bitmap.sv hsw_valid_tracker.sv hsw_victim_mul.sv hsw_victim_lists.sv hsw_victim_score.sv hsw_victim_select.sv hsw_events_proof.sv --top hsw_events_proof
reach: read_slang -D SYNTHESIS -D REACH -I . hsw_pkg.sv hsw_valid_pkg.sv hsw_fifo.sv hsw_ram_1r1w.sv hsw_valid_dram.sv hsw_valid_chunks.sv hsw_valid_victim.sv hsw_valid_sweep.sv hsw_valid_bitmap.sv hsw_valid_tracker.sv hsw_victim_mul.sv hsw_victim_lists.sv hsw_victim_score.sv hsw_victim_select.sv hsw_events_proof.sv --top hsw_events_proof
hierarchy -top hsw_events_proof
cutpoint w:u_valid.rec_valid w:u_valid.rec_head w:u_valid.close_valid w:u_valid.close_head w:u_valid.chunk_valid w:u_valid.chunk_head
cutpoint w:u_valid.op_ready w:u_valid.ram_count w:u_valid.ram_stream
cutpoint w:u_victim.ev_pop
prep -top hsw_events_proof
reach: chformal -remove c:EventQueueNoOverflow c:EventsAfterRoomBounded c:EventsAfterRoomFall c:LemmaLateInFlight c:LemmaLateCount c:LemmaQueueRoom c:LemmaFlagLevel c:LemmaQueueCount

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/common/hsw_fifo.sv
../../rtl/common/hsw_ram_1r1w.sv
../../rtl/valid/hsw_valid_pkg.sv
../../rtl/valid/hsw_valid_dram.sv
../../rtl/valid/hsw_valid_chunks.sv
../../rtl/valid/hsw_valid_victim.sv
../../rtl/valid/hsw_valid_sweep.sv
../../rtl/valid/hsw_valid_bitmap.sv
../../rtl/valid/hsw_valid_tracker.sv
../../rtl/sb/hsw_victim_mul.sv
../../rtl/sb/hsw_victim_lists.sv
../../rtl/sb/hsw_victim_score.sv
../../rtl/sb/hsw_victim_select.sv
hsw_events_proof.sv
