[tasks]
budget
grants
wait

[options]
timeout 900
grants: timeout 300
budget: mode prove
grants: mode prove
wait: mode bmc
wait: depth 40

[engines]
budget: abc pdr
grants: abc pdr
wait: abc bmc3

[script]
budget: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_power_sched.sv tmb_power_sched_props.sv --top tmb_power_sched_props -G CHECK=0
grants: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_power_sched.sv tmb_power_sched_props.sv --top tmb_power_sched_props -G CHECK=1
wait: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_power_sched.sv tmb_power_sched_props.sv --top tmb_power_sched_props -G CHECK=2
prep -top tmb_power_sched_props

[files]
rtl/pkg/tmb_pkg.sv
grants: rtl/pkg/small/tmb_build_pkg.sv
budget: formal/tmb_build_pkg.sv
wait: formal/tmb_build_pkg.sv
rtl/root/tmb_power_sched.sv
formal/tmb_power_sched_props.sv
