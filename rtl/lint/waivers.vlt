`verilator_config

// The delimiter word gives its own lane, so the measured lane has no load.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*phy_meas_lane*"

// The notice queue walks the slot order and treats a disabled slot as empty,
// so the slot count of the register file has no load.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*cfg_pin_count*"

// Every unit keys on the frame number and frame cycle rather than the frame
// start pulse, which stays on the time base for its own checker.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*tb_frame_start*"
