+incdir+rtl/include
-f rtl/dd/job/files.f
dv/dd/checkers/rsy_dd_job_chk.sv
dv/dd/checkers/rsy_dd_order_job_chk.sv
dv/dd/unit/job/rsy_dd_job_tb.sv
dv/dd/checkers/rsy_dd_progress_chk.sv
