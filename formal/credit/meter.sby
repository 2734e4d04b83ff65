[tasks]
idle
landings
landings_from_pick
covers

[options]
idle: mode prove
idle: depth 4
landings: mode bmc
landings: depth 48
landings_from_pick: mode bmc
landings_from_pick: depth 48
covers: mode cover
covers: depth 24

[engines]
smtbmc yices

[script]
idle: read_slang -D SYNTHESIS -D IDLE_LEMMA -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
landings: read_slang -D SYNTHESIS -D SMALLEST_SB -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
landings_from_pick: read_slang -D SYNTHESIS -D SMALLEST_SB -D PICK_ONLY -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
covers: read_slang -D SYNTHESIS -D SMALLEST_SB -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
hierarchy -top hsw_meter_proof
cutpoint w:u_wm.u_calc.status_o w:u_wm.u_calc.status_valid_o
prep -top hsw_meter_proof
idle: chformal -remove c:MeterPaysWithinLandings
landings: chformal -remove c:MeteringEndsWhenGcIdle c:NothingBeforeReady
landings_from_pick: chformal -remove c:MeteringEndsWhenGcIdle c:NothingBeforeReady
idle: chformal -cover -remove
landings: chformal -cover -remove
landings_from_pick: chformal -cover -remove
covers: chformal -assert -remove

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/wm/hsw_wm_calc.sv
../../rtl/wm/hsw_wm_meter.sv
../../rtl/wm/hsw_wm_ctrl.sv
hsw_meter_proof.sv
