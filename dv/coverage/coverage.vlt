// Line and branch coverage counts the design only, the coverage build's copy of the testbench top included
`verilator_config

coverage_off -file "*dv/*"
