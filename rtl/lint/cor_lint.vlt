`verilator_config

// Assertions name the reset in their disable clause, which is not a synchronous use of it
lint_off -rule SYNCASYNCNET

// Outputs left open at an instance are unused on purpose in that build
lint_off -rule PINCONNECTEMPTY

// Every build's configuration package has the same name, and its file names the build
lint_off -rule DECLFILENAME -file "*rtl/cfg/*"

// The safety manager's error answer depends on the write bit of the request, and a queued core
// write commits only without an error. The commit bit shares the request struct, so the linter
// sees a loop that the bits do not form.
lint_off -rule UNOPTFLAT -file "*rtl/sys/cor_cfg.sv" -match "*port_commit*"
