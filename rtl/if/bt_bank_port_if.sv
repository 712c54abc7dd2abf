// Ingress to bank: credited requests, snoop responses and the per-core ordered message streams.
interface bt_bank_port_if;
  import bt_pkg::*;

  // REQUESTS
  logic                            req_valid;
  bank_req_t                       req;
  logic      [NUM_CORES-1:0]       req_credit;  // one pulse per input-queue slot freed

  // SNOOP RESPONSES
  logic                            srsp_valid;
  logic                            srsp_ready;
  snp_rsp_t                        srsp;

  // ORDERED RESPONSES AND SNOOPS
  logic      [NUM_CORES-1:0]       msg_valid;
  core_msg_t [NUM_CORES-1:0]       msg;
  logic      [NUM_CORES-1:0]       msg_ready;

  // STATUS
  logic                            bank_ready;  // initialization or restore finished
  logic                            wake;  // a request for this bank was decoded

  modport ingress(
      output req_valid,
      output req,
      input req_credit,
      output srsp_valid,
      input srsp_ready,
      output srsp,
      input msg_valid,
      input msg,
      output msg_ready,
      input bank_ready,
      output wake
  );

  modport bank(
      input req_valid,
      input req,
      output req_credit,
      input srsp_valid,
      output srsp_ready,
      input srsp,
      output msg_valid,
      output msg,
      input msg_ready,
      output bank_ready,
      input wake
  );

endinterface
