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

  // Re-seeding: a RESEED record accepted; a record of a read whose summary carries
  // RESEED_OVERFLOW; a RESEED record with positions on a locate job; and a read that ended
  // ABORTED with a qualifying first-round record as the last record it wrote, so the abort
  // came after that SMEM entered the pending store and before anything after it was written.
  // The ports do not tell whether its re-seed search was waiting or running.
  typedef enum bit [1:0] {
    RESEED_RECORD,
    RESEED_STORE_FULL,
    RESEED_LOCATE,
    RESEED_ABORT
  } reseed_kind_t;

  reseed_kind_t reseed_kind;

  covergroup reseed_cg;
    kind: coverpoint reseed_kind {
      bins record = {RESEED_RECORD};
      bins store_full = {RESEED_STORE_FULL};
      bins locate = {RESEED_LOCATE};
      bins abort = {RESEED_ABORT};
    }
  endgroup

  reseed_cg reseed_cover = new;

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
    cover_reseed(id, read, record);
  endfunction

  function automatic void cover_reseed(int id, int read, bit [255:0] record);
    int reseed_len = int'(b_desc[id][`KN_DESC_RESEED_LEN]);
    int reseed_width = int'(b_desc[id][`KN_DESC_RESEED_WIDTH]);
    bit [255:0] summary_beat = host.peek(b_res_addr[id] + 16 * read);
    bit [127:0] summary = (read % 2 == 0) ? summary_beat[127:0] : summary_beat[255:128];
    bit reseed = record[8*'h18+`KN_SREC_FLAG_RESEED];
    int match_start = int'(field(record, 'h12, 2));
    int match_end = int'(field(record, 'h14, 2));

    if (reseed_len == 0) return;
    if (reseed) begin
      reseed_kind = RESEED_RECORD;
      reseed_cover.sample();
    end
    if (summary[127:120] != ST_ABORTED && summary[8*'h0E+`KN_FLAG_RESEED_OVERFLOW]) begin
      reseed_kind = RESEED_STORE_FULL;
      reseed_cover.sample();
    end
    if (reseed && b_job[id] == JOB_LOCATE && field(record, 'h16, 2) > 0) begin
      reseed_kind = RESEED_LOCATE;
      reseed_cover.sample();
    end
    if (summary[127:120] == ST_ABORTED && !reseed && match_end - match_start >= b_min_len[id] &&
        match_end - match_start >= reseed_len && field(record, 10, 5) <= reseed_width &&
        last_record_of_read(id, read, record)) begin
      reseed_kind = RESEED_ABORT;
      reseed_cover.sample();
    end
  endfunction

  // Whether the record is the read's last SMEM record in the result area
  function automatic bit last_record_of_read(int id, int read, bit [255:0] record);
    longint stream = b_res_addr[id] + align32(16 * b_count[id]);
    bit [255:0] last = '0;
    for (longint i = 0; i < b_records[id]; i++) begin
      bit [255:0] slot;
      if (host.peek_written(stream + 32 * i) != 32'hffff_ffff) continue;
      slot = host.peek(stream + 32 * i);
      if (slot[8*'h0F+:8] == 1 && field(slot, 'h10, 2) == read) last = slot;
    end
    return last == record;
  endfunction
