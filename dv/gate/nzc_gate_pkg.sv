package nzc_gate_pkg;
  import nzc_pkg::*;

  localparam int unsigned GATE_CARRIER = 5;

  // the first job of a started carrier, as the buffer offers it: epoch and discontinuity flags set and
  // the resume index just past the filter history
  function automatic nzc_job_t fresh_job();
    nzc_job_t job;
    job = '0;
    job.carrier = NZC_CARRIER_W'(GATE_CARRIER);
    job.flags.epoch = 1'b1;
    job.flags.disc = 1'b1;
    job.resume = NZC_BUF_IDX_W'(NZC_HISTORY);
    job.sample_number = NZC_SAMPLE_NUMBER_W'(NZC_HISTORY);
    job.hb_count = NZC_HB_W'(1);
    return job;
  endfunction
endpackage
