rtl/sched/pip_sched_pkg.sv
rtl/sched/pip_sched_range.sv
rtl/sched/pip_sched_issue.sv
rtl/sched/pip_sched_sb.sv
rtl/sched/pip_sched_hz.sv
rtl/sched/pip_sched_ixq.sv
rtl/sched/pip_sched.sv
