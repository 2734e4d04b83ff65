[tasks]
idle
landings
landings_from_ports
landings_induction
landings_from_ports_induction
covers
covers_from_ports

[options]
idle: mode prove
idle: depth 4
landings: mode bmc
landings: depth 38
landings_from_ports: mode bmc
landings_from_ports: depth 40
landings_induction: mode prove
landings_induction: depth 4
landings_from_ports_induction: mode prove
landings_from_ports_induction: depth 4
covers: mode cover
covers: depth 24
covers_from_ports: mode cover
covers_from_ports: depth 40

[engines]
smtbmc yices

[script]
idle: read_slang -D SYNTHESIS -D IDLE_LEMMA -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
landings: read_slang -D SYNTHESIS -D SMALLEST_SB -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
landings_from_ports: read_slang -D SYNTHESIS -D SMALLEST_SB -D PORT_EVENTS -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
landings_induction: read_slang -D SYNTHESIS -D SMALLEST_SB -D LANDING_LEMMAS -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
landings_from_ports_induction: read_slang -D SYNTHESIS -D SMALLEST_SB -D PORT_EVENTS -D LANDING_LEMMAS -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
covers: read_slang -D SYNTHESIS -D SMALLEST_SB -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
covers_from_ports: read_slang -D SYNTHESIS -D SMALLEST_SB -D PORT_EVENTS -I . hsw_pkg.sv hsw_wm_calc.sv hsw_wm_meter.sv hsw_wm_ctrl.sv hsw_meter_proof.sv --top hsw_meter_proof
hierarchy -top hsw_meter_proof
cutpoint w:u_wm.u_calc.status_o w:u_wm.u_calc.status_valid_o
prep -top hsw_meter_proof
idle: chformal -remove c:MeterPaysWithinLandings
landings: chformal -remove c:MeteringEndsWhenGcIdle c:GcStopsWhenDry c:NothingBeforeReady
landings_from_ports: chformal -remove c:MeteringEndsWhenGcIdle c:GcStopsWhenDry c:NothingBeforeReady
landings_induction: chformal -remove c:MeteringEndsWhenGcIdle c:GcStopsWhenDry c:NothingBeforeReady
landings_from_ports_induction: chformal -remove c:MeteringEndsWhenGcIdle c:GcStopsWhenDry c:NothingBeforeReady
idle: chformal -cover -remove
landings: chformal -cover -remove
landings_from_ports: chformal -cover -remove
landings_induction: chformal -cover -remove
landings_from_ports_induction: chformal -cover -remove
covers: chformal -assert -remove
covers_from_ports: chformal -assert -remove

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/wm/hsw_wm_calc.sv
../../rtl/wm/hsw_wm_meter.sv
../../rtl/wm/hsw_wm_ctrl.sv
hsw_meter_proof.sv
