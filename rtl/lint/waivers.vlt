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

// The register file and the arrival monitor do not have the ranging ports yet,
// and the frame ring keeps only the low word of the burst descriptor, so these
// outputs have no load at the top until those units grow.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*plan_burst_data*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*disc_log_*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*ev_disc_ovf*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*ev_range*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*range_fail_onu*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*mon_eqd_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*eqd_done_*"
