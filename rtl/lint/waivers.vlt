`verilator_config

// The arrival monitor is not built yet, so the PHY measurement and energy
// inputs of the top have no load.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*phy_*"

// The notice queue and the ranging windows are not built yet, so the active
// pinned-slot table, the ranging globals and the ready outputs of the pinned
// and quiet-window inputs of pk_plan have no load at the top.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*cfg_qw_allow*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*cfg_eqd_max*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*cfg_resp_time*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*cfg_pin*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*plan_pin_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*plan_qw_ready*"

// The frame start pulse is kept at the top for the arrival monitor and the
// statistics, which are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*tb_frame_start*"
