`verilator_config
// Package constants are shared by every unit, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/bcf_pkg.sv"
// Each unit reads only its own fields of the run-time settings struct
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: 'csr'*"
// Formats are decoded through packed structs, so reserved and foreign fields stay unread
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: '*header'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: 'tbl_req'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*signal are not used: 'as_*'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*variable are not used: 'as_*'*"
// FIFO status outputs that a user does not need are left open on purpose
lint_off -rule PINCONNECTEMPTY
// Every unit takes the build configuration, and some use no depth from it
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'CFG'*"
// Struct member names only; Verilator renames them in its C++ output
lint_off -rule SYMRSVDWORD -file "*/bcf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bcf_crc_pkg.sv"
// Reset crossings. Verilator counts a reset that an assertion samples ($past, or a clocked property
// outside disable iff) as a synchronous use. That is all these nets have besides their async use.
lint_off -rule SYNCASYNCNET -file "*" -match "*async: 'rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*async: 'presetn'"
lint_off -rule SYNCASYNCNET -file "*" -match "*async: '*core_rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*async: '*u_apb.pair_rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*async: '*u_apb.__Vcellout__u_reset_sync__q'"
// The APB reset of the register bridge is also the data of u_reset_sync, whose outputs reset the APB
// slave state two pclk edges after the fall, so the launch of a request never changes between
// edges. Its async use clears PREADY, PRDATA and PSLVERR at once, and no flop reads them. The other
// crossings of the bridge need no waiver: the core reset reaches the pclk side through u_reset_sync
// and through the ack and CORE_READY synchronizers, the answer fields have no reset and hold from
// done until the request falls, and the request fields hold from the launch until the acknowledge.
lint_off -rule SYNCASYNCNET -file "*" -match "*async: '*apb_rst_n'"
lint_off -rule UNUSEDPARAM -file "*/bcf_*_pkg.sv"
