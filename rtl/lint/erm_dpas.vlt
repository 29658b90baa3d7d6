`verilator_config
// The APB protection attributes are accepted and ignored, as the interface specifies
lint_off -rule UNUSEDSIGNAL -file "*erm_dpas.v" -match "*pprot*"
// Every module includes the shared definitions and uses only some of them
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'ERM_*"
// In the DP build each stage's held B store takes one half of every B beat
lint_off -rule UNUSEDSIGNAL -file "*erm_bhold.v" -match "*bh_wr_*"
