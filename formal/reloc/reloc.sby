[tasks]
progress
cas
covers

[options]
progress: mode bmc
cas: mode bmc
progress: depth 16
cas: depth 14
covers: mode cover
covers: depth 20

[engines]
smtbmc yices

[script]
! sed -e 's/RelocSlots = 128;/RelocSlots = 8;/' -e 's/GcReadSlots = 32;/GcReadSlots = 4;/' hsw_pkg.sv > hsw_pkg_reduced.sv
read_slang -D SYNTHESIS -I . hsw_pkg_reduced.sv hsw_fifo.sv hsw_ram_1r1w.sv hsw_gc_scan.sv hsw_gc_engine.sv hsw_reloc_proof.sv --top hsw_reloc_proof
hierarchy -top hsw_reloc_proof
prep -top hsw_reloc_proof
progress: chformal -remove c:CasBufferInPool c:CasBufferFilled c:CasLba c:CasExpectPpa c:CasKind c:CasIdFree
progress: chformal -cover -remove
cas: chformal -cover -remove
covers: chformal -assert -remove
cas: chformal -remove c:ReadBufferInPool c:ReadBufferFree c:ReadBuffersDistinct c:CasFollowsBeat c:LandedReported c:DiscardReported c:NoReportWithoutAnswer

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/common/hsw_fifo.sv
../../rtl/common/hsw_ram_1r1w.sv
../../rtl/gc/hsw_gc_scan.sv
../../rtl/gc/hsw_gc_engine.sv
hsw_reloc_proof.sv
