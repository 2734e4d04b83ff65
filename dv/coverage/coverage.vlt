// Line and branch coverage counts the design only
`verilator_config

coverage_off -file "*dv/*"
coverage_off -file "*coverage/tb/*"
