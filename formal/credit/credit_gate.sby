[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . hsw_pkg.sv hsw_intake_credit.sv hsw_credit_gate_proof.sv --top hsw_credit_gate_proof
prep -top hsw_credit_gate_proof

[files]
../../rtl/common/hsw_pkg.sv
../../rtl/common/hsw_assert.svh
../../rtl/intake/hsw_intake_credit.sv
hsw_credit_gate_proof.sv
