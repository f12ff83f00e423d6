  // Cover points of the SMEM records that the scoreboard accepted

  typedef enum bit [2:0] {
    SMEM_PLAIN,
    SMEM_PALINDROME,
    SMEM_END_AT_N,
    SMEM_END_AT_READ_END,
    SMEM_CAP_EXACT
  } smem_kind_t;

  smem_kind_t smem_kind;

  covergroup smem_cg;
    kind: coverpoint smem_kind {
      bins palindrome = {SMEM_PALINDROME};
      bins end_at_n = {SMEM_END_AT_N};
      bins end_at_read_end = {SMEM_END_AT_READ_END};
      bins cap_exact = {SMEM_CAP_EXACT};
    }
  endgroup

  smem_cg smem_cover = new;

  // A palindrome's interval equals that of its reverse complement (k = l)
  function automatic void cover_smem(int id, int read, bit [255:0] record);
    chandle batch = b_handle[id];
    longint k = field(record, 0, 5);
    longint l = field(record, 5, 5);
    longint s = field(record, 10, 5);
    int match_end = int'(field(record, 'h14, 2));
    int length = kn_model_batch_length(batch, read);

    if (k == l && s > 0) begin
      smem_kind = SMEM_PALINDROME;
      smem_cover.sample();
    end
    if (match_end == length) begin
      smem_kind = SMEM_END_AT_READ_END;
      smem_cover.sample();
    end else if (match_end < length && base_code(kn_model_batch_byte(batch, read, match_end)) < 0) begin
      smem_kind = SMEM_END_AT_N;
      smem_cover.sample();
    end
    if (b_job[id] == JOB_LOCATE && s == longint'(b_cap[id])) begin
      smem_kind = SMEM_CAP_EXACT;
      smem_cover.sample();
    end
  endfunction
