[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ingress_replay_check bxw_pkg.sv bxw_formal_pkg.sv bxw_ingress_replay.sv ingress_replay_check.sv
prep -top ingress_replay_check

[files]
../rtl/common/bxw_pkg.sv
bxw_formal_pkg.sv
../rtl/bxw_ingress_replay.sv
ingress_replay_check.sv
