# the mutated reset value lasts one cycle and is masked by running, so the register is left
# unmatched and the changeover start is proved together with the running flip-flop, amended in
# through the two outputs that carry it
[match *]
gold-nomatch change_law_q
gate-nomatch change_law_q
gold-nomatch running_q
gate-nomatch running_q
gold-nomatch u_ref.running_i
gate-nomatch u_ref.running_i
gold-nomatch u_out.running_i
gate-nomatch u_out.running_i

[partition *]
amend gate.running
amend cfg.pwm_status
