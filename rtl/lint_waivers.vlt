`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"  // shared include files: each module uses only some of their definitions
lint_off -rule UNUSEDSIGNAL -file "*rtl/pgw_ram_sp.v" -match "*'rst_n'*"  // the RAM macro has no reset, so only the flop branch reads rst_n
