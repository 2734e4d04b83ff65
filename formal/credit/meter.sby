[tasks]
idle
landings

[options]
idle: mode prove
idle: depth 4
landings: mode bmc
landings: depth 48

[engines]
smtbmc yices

[script]
idle: read_slang -D SYNTHESIS -D IDLE_LEMMA -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
landings: read_slang -D SYNTHESIS -D SMALLEST_SB -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
hierarchy -top hsw_meter_proof
cutpoint hsw_wm_ctrl/u_calc
prep -top hsw_meter_proof
idle: chformal -remove c:MeterPaysWithinLandings
landings: chformal -remove c:MeteringEndsWhenGcIdle c:NothingBeforeReady

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/wm/hsw_wm_calc.sv
../../rtl/wm/hsw_wm_meter.sv
../../rtl/wm/hsw_wm_ctrl.sv
hsw_meter_proof.sv
