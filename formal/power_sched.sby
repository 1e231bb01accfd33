[tasks]
budget
grants
wait
reach

[options]
timeout 300
budget: mode prove
budget: depth 4
grants: mode prove
wait: mode prove
wait: depth 4
reach: mode cover
reach: depth 16

[engines]
budget: smtbmc yices
grants: abc pdr
wait: smtbmc yices
reach: smtbmc boolector

[script]
budget: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_power_sched.sv tmb_power_sched_props.sv --top tmb_power_sched_props -G CHECK=0
grants: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_power_sched.sv tmb_power_sched_props.sv --top tmb_power_sched_props -G CHECK=1
wait: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_power_sched.sv tmb_power_sched_props.sv --top tmb_power_sched_props -G CHECK=2
reach: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_power_sched.sv tmb_power_sched_props.sv --top tmb_power_sched_props -G CHECK=2
prep -top tmb_power_sched_props

[files]
rtl/pkg/tmb_pkg.sv
grants: rtl/pkg/small/tmb_build_pkg.sv
budget: formal/tmb_build_pkg.sv
wait: formal/tmb_build_pkg.sv
reach: formal/tmb_build_pkg.sv
rtl/root/tmb_power_sched.sv
formal/tmb_power_sched_props.sv
