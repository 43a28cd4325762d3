// Scoring cover points

module ud_cover_score
  import ud_pkg::*;
#(
    parameter int unsigned NumJobs = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input ud_frame_t                 frame_i,
    input logic      [FrameTagW-1:0] request_tag,
    input logic                      load,
    input logic      [  NumJobs-1:0] job_valid_q,
    input ud_tag_t   [  NumJobs-1:0] job_tag_q
);

  logic checks_off;
  logic closing_bad;
  logic [NumJobs-1:0] job_hit;

  assign checks_off  = !rst_ni;
  assign closing_bad = frame_i.valid && frame_i.bad;

  for (genvar j = 0; j < NumJobs; j++) begin : g_job
    assign job_hit[j] = job_valid_q[j] && (job_tag_q[j].frame_tag == frame_i.frame_tag);
  end

  // Records of a bad frame entering and inside the leaf fetch
  cp_bad_frame_admitting :
  cover property (@(posedge clk_i) disable iff (checks_off)
      closing_bad && load && (request_tag == frame_i.frame_tag));

  cp_bad_frame_scoring :
  cover property (@(posedge clk_i) disable iff (checks_off) closing_bad && (job_hit != '0));

endmodule

bind ud_score ud_cover_score u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .frame_i    (frame_i),
    .request_tag(score_req_i.tag.frame_tag),
    .load       (load),
    .job_valid_q(job_valid_q),
    .job_tag_q  (job_tag_q)
);
