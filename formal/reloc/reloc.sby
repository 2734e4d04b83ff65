[tasks]
progress
cas
cas_ppa
covers

[options]
progress: mode bmc
cas: mode bmc
progress: depth 17
cas: depth 17
cas_ppa: mode bmc
cas_ppa: depth 14
covers: mode cover
covers: depth 18

[engines]
smtbmc yices

[script]
! sed -e 's/RelocSlots = 128;/RelocSlots = 8;/' -e 's/GcReadSlots = 32;/GcReadSlots = 4;/' hsw_pkg.sv > hsw_pkg_reduced.sv
read_slang -D SYNTHESIS -I . hsw_pkg_reduced.sv hsw_fifo.sv hsw_ram_1r1w.sv hsw_gc_scan.sv hsw_gc_alloc.sv hsw_gc_engine.sv hsw_reloc_proof.sv --top hsw_reloc_proof
hierarchy -top hsw_reloc_proof
prep -top hsw_reloc_proof
progress: chformal -remove c:CasBufferInPool c:CasBufferFilled c:CasLba c:CasExpectPpa c:CasKind c:CasIdFree
progress: chformal -cover -remove
cas: chformal -cover -remove
cas_ppa: chformal -cover -remove
covers: chformal -assert -remove
cas: chformal -remove c:ReadBufferInPool c:ReadBufferFree c:ReadBuffersDistinct c:CasFollowsBeat c:LandedReported c:DiscardReported c:NoReportWithoutAnswer c:CasExpectPpa
cas_ppa: chformal -remove c:ReadBufferInPool c:ReadBufferFree c:ReadBuffersDistinct c:CasFollowsBeat c:LandedReported c:DiscardReported c:NoReportWithoutAnswer c:CasBufferInPool c:CasBufferFilled c:CasLba c:CasKind c:CasIdFree

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/common/hsw_fifo.sv
../../rtl/common/hsw_ram_1r1w.sv
../../rtl/gc/hsw_gc_scan.sv
../../rtl/gc/hsw_gc_alloc.sv
../../rtl/gc/hsw_gc_engine.sv
hsw_reloc_proof.sv
