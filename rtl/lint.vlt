`verilator_config
// Package constants are shared by every unit, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/bcf_pkg.sv"
// Each unit reads only its own fields of the run-time settings struct
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: 'csr'*"
// Formats are decoded through packed structs, so reserved and foreign fields stay unread
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: '*header'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: 'tbl_req'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: 'as_*'*"
// FIFO status outputs that a user does not need are left open on purpose
lint_off -rule PINCONNECTEMPTY
// Every unit takes the build configuration, and some use no depth from it
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'CFG'*"
// Struct member names only; Verilator renames them in its C++ output
lint_off -rule SYMRSVDWORD -file "*/bcf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bcf_crc_pkg.sv"
// Assertions read the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
lint_off -rule UNUSEDPARAM -file "*/bcf_*_pkg.sv"
