# The reset value of main_end_q is read only while observe_q is set, and the accept that sets
# observe_q also clears main_end_q, so the mutated reset value never reaches instr. The flag is left
# unmatched and the partitions that read observe_q take its gold definition. k-induction cannot
# reach the invariant of the merged word from a free state, so PDR proves that partition.
[match *]
gold-nomatch main_end_q
gate-nomatch main_end_q

[partition *]
amend observe_q

[strategy pdr]
use sby
engine abc pdr
timeout 600
apply sid_dp.merged

# Yices had not finished the base case of the coefficient bank's partition after 30 minutes, and
# bitwuzla proves it in about 3.5 minutes of processor time, so the bank is proved with bitwuzla.
[strategy bank]
use sby
engine smtbmc bitwuzla
depth 4
timeout 600
apply sid_dp.u_bank.bank_q
