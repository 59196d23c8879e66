rtl/dd/job/rsy_dd_job_check.v
rtl/dd/job/rsy_dd_job.v
