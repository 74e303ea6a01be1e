// Update requests and results between the scheduler and one worker

interface otf_kf_if;
  import otf_pkg::*;

  logic req_valid;
  kf_req_t req;
  logic res_valid;
  kf_res_t res;

  modport sched(output req_valid, req, input res_valid, res);
  modport worker(input req_valid, req, output res_valid, res);
endinterface
