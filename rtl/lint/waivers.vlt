`verilator_config

// The delimiter word gives its own lane, so the measured lane has no load.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*phy_meas_lane*"

// The monitor's events, its pk_range handshakes, its received-burst events and
// the second record read port wait at the top for pk_csr, pk_range and pk_stat.
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*mon_*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*rx_*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*ev_mon_*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*ev_rogue*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*rogue_frame_count*"
lint_off -rule UNUSEDSIGNAL -file "*/pk_top.v" -match "*stat_ring_rd_*"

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
