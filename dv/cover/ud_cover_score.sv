// Scoring cover points

module ud_cover_score
  import ud_pkg::*;
#(
    parameter int unsigned TenantJobs = 2,
    parameter int unsigned NumJobs    = TenantJobs * NumTenants
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    // Only the frame tag of a request is read here
    // verilator lint_off UNUSEDSIGNAL
    input ud_score_req_t               score_req_i[NumTenants],
    // verilator lint_on UNUSEDSIGNAL
    input ud_frame_t                   frame_i,
    input logic          [NumJobs-1:0] load,
    input logic          [NumJobs-1:0] job_valid,
    input ud_tag_t       [NumJobs-1:0] job_tag_q
);

  logic checks_off;
  logic closing_bad;
  logic [NumJobs-1:0] load_hit;
  logic [NumJobs-1:0] job_hit;

  assign checks_off  = !rst_ni;
  assign closing_bad = frame_i.valid && frame_i.bad;

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    for (genvar s = 0; s < TenantJobs; s++) begin : g_job
      assign load_hit[t*TenantJobs+s] = load[t*TenantJobs+s]
          && (score_req_i[t].tag.frame_tag == frame_i.frame_tag);
      assign job_hit[t*TenantJobs+s] = job_valid[t*TenantJobs+s]
          && (job_tag_q[t*TenantJobs+s].frame_tag == frame_i.frame_tag);
    end
  end

  // Records of a bad frame entering and inside the leaf fetch
  cp_bad_frame_admitting :
  cover property (@(posedge clk_i) disable iff (checks_off) closing_bad && (load_hit != '0));

  cp_bad_frame_scoring :
  cover property (@(posedge clk_i) disable iff (checks_off) closing_bad && (job_hit != '0));

endmodule

bind ud_score ud_cover_score #(
    .TenantJobs(TenantJobs)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .score_req_i(score_req_i),
    .frame_i    (frame_i),
    .load       (load),
    .job_valid  (job_valid),
    .job_tag_q  (job_tag_q)
);
