rtl/dd/job/rsy_dd_job.v
