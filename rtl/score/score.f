rtl/score/ud_score_bank.sv
rtl/score/ud_score_sum.sv
rtl/score/ud_score_fault.sv
rtl/score/ud_score_jobs.sv
rtl/score/ud_score.sv
