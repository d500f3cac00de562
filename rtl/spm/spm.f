rtl/spm/czn_spm_decode.sv
rtl/spm/czn_spm_queue.sv
rtl/spm/czn_spm_arb.sv
rtl/spm/czn_spm_bank.sv
rtl/spm/czn_spm.sv
rtl/spm/czn_spm_queue_chk.sv
rtl/spm/czn_spm_arb_chk.sv
rtl/spm/czn_spm_chk.sv
rtl/spm/czn_spm_bank_chk.sv
rtl/spm/czn_spm_bind.sv
