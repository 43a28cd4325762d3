// Scheduler unit test classes

package ud_sched_tb_pkg;
  import ud_pkg::*;

  // Seeded xorshift generator
  class rng_c;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % 32'(hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // Test settings
  typedef struct {
    string name;
    int unsigned seed;
    int tenants;
    int frames;
    int min_len;
    int max_len;
    int short_pct;
    int min_payload;
    int max_payload;
    int min_offset;
    int max_offset;
    int min_rows;
    int max_rows;
    bit exact_rows;
    int first_bank_rows;
    bit split_banks;
    int pool_fields;
    int type_pct;
    int bad_pct;
    int gap_pct;
    int min_frame_gap;
    int frame_gap;
    int ready_pct;
    int release_max;
    int credit_max;
    int claim_pct;
    bit owner_claims;
    bit shared_claims;
    bit wheel;
    int slot_stride;
    bit fit;
    bit fit_mix;
    bit fault;
    bit fault_idle;
    int fault_latch;
    bit commit;
    bit no_overflow;
    bit latency;
    bit bubble;
    bit parallel;
    bit skew_wheel;
    bit deficit_rows;
    bit own_rows;
    bit idle_owner;
    int abort_at;
  } test_cfg_t;

  // One message of the synthetic feed
  class msg_c;
    int unsigned seq;
    int frame_tag;
    int msg_no;
    int mtype;
    int start_beat;
    int done_beat;
    int land_beat[NumFields];
    logic [NumFields-1:0] absent;
    bit bad_frame;
    longint close_cycle;
    longint land_cycle[NumFields];
    longint done_cycle;
    longint start_cycle;

    // Per tenant, predicted at the start
    bit sub[NumTenants];
    bit strict[NumTenants];
    bit slot[NumTenants];
    bit admitted[NumTenants];
    bit offered[NumTenants];
    bit last_own[NumTenants];
    bit last_free[NumTenants];
    int next_row[NumTenants][NumBanks];
    longint last_grant[NumTenants];

    function new();
      bad_frame   = 1'b0;
      close_cycle = -1;
      done_cycle  = -1;
      start_cycle = -1;
      absent      = '0;
      for (int f = 0; f < NumFields; f++) begin
        land_beat[f]  = -1;
        land_cycle[f] = -1;
      end
      for (int t = 0; t < NumTenants; t++) begin
        sub[t]        = 1'b0;
        strict[t]     = 1'b1;
        slot[t]       = 1'b0;
        admitted[t]   = 1'b0;
        offered[t]    = 1'b0;
        last_own[t]   = 1'b0;
        last_free[t]  = 1'b0;
        last_grant[t] = -1;
        for (int b = 0; b < NumBanks; b++) next_row[t][b] = 0;
      end
    endfunction
  endclass

  // One cycle of ingress updates
  class beat_c;
    int msg[2];
    bit start[2];
    bit done[2];
    int beat;
    bit close;
    bit bad;
    int frame_tag;

    function new();
      msg = '{-1, -1};
      start = '{0, 0};
      done = '{0, 0};
      beat = 0;
      close = 1'b0;
      bad = 1'b0;
      frame_tag = 0;
    endfunction
  endclass

  // Every key carries its message and field so that a vector can be traced back
  function automatic logic [KeyW-1:0] key_of(int unsigned seq, int f);
    return {seq[26:0], 5'(f)};
  endfunction

endpackage
