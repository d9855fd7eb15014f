  // expected outputs, in the order the model predicted them
  typedef struct {
    tag_t tag;
    longint addr;
    int length;
    byte unsigned bytes[$];
  } meta_write_t;

  hal_be_beat_t exp_h2d[$];
  hal_be_beat_t exp_d2h[$];
  meta_write_t exp_meta[$];
  // metadata writes due by the end of each packet, in packet order
  int exp_meta_due[$];
  tag_t exp_done[$];
  byte unsigned exp_err[tag_t];
  bit exp_rd_err[tag_t];
  int h2d_inside[tag_t];
  int d2h_inside[tag_t];
  fn_t tag_fn[tag_t];
  int fn_inside[NUM_FN];
  // cycles with the input ready since the function's last beat went in
  longint fn_last_accept[NUM_FN];
  int meta_presented;
  int meta_written;
  int done_seen;
  int errs_seen;
  bit scoring;

  function automatic void compare_beat(string what, hal_be_beat_t seen, hal_be_beat_t expected);
    check({what, " data"}, seen.data == expected.data, 1);
    check({what, " keep"}, seen.keep, expected.keep);
    check({what, " tag"}, seen.tag, expected.tag);
    check({what, " offset"}, seen.offset, expected.offset);
    check({what, " poison"}, seen.poison, expected.poison);
    check({what, " last"}, seen.last, expected.last);
    check({what, " meta_valid"}, seen.meta_valid, expected.meta_valid);
    check({what, " meta"}, seen.meta, expected.meta);
    check({what, " meta_chunk"}, seen.meta_chunk, expected.meta_chunk);
    check({what, " no_write"}, seen.no_write, expected.no_write);
  endfunction

  function automatic void clear_score();
    exp_h2d.delete();
    exp_d2h.delete();
    exp_meta.delete();
    exp_meta_due.delete();
    exp_done.delete();
    exp_err.delete();
    exp_rd_err.delete();
    h2d_inside.delete();
    d2h_inside.delete();
    foreach (fn_inside[f]) fn_inside[f] = 0;
    meta_presented = 0;
    meta_written = 0;
  endfunction

  logic meta_wr_valid_q;
  logic meta_wr_ready_q;

  always @(posedge clk) begin
    if (!rst_n || !scoring) begin
      meta_wr_valid_q <= 1'b0;
    end else begin
      // a beat in the engine keeps its function busy, and busy ends soon after
      for (int f = 0; f < NUM_FN; f++) begin
        if (fn_inside[f] > 0) check($sformatf("fn %0d busy with a beat inside", f), fn_busy[f], 1);
        // the pipeline moves only when it takes input, so count those cycles
        if (h2d_ready) fn_last_accept[f]++;
        if (fn_busy[f] && fn_inside[f] == 0 && fn_last_accept[f] > 6) begin
          check($sformatf("fn %0d busy without a beat", f), 0, 1);
        end
      end

      // host to device
      if (h2d_valid && h2d_ready) begin
        fn_t f;
        f = tag_fn[h2d_in.tag];
        fn_last_accept[f] = 0;
        if (!h2d_in.meta_chunk) fn_inside[f]++;
      end
      if (h2d_out_valid && h2d_out_ready) begin
        if (exp_h2d.size() == 0) begin
          check("h2d beat expected", 0, 1);
        end else begin
          compare_beat("h2d", h2d_out, exp_h2d.pop_front());
          h2d_inside[h2d_out.tag]--;
          fn_inside[tag_fn[h2d_out.tag]]--;
        end
      end
      if (h2d_done_out_valid) begin
        done_seen++;
        if (exp_done.size() == 0) begin
          check("h2d done expected", 0, 1);
        end else begin
          check("h2d done order", h2d_done_out_tag, exp_done.pop_front());
          check("h2d done after the beats", h2d_inside[h2d_done_out_tag], 0);
        end
      end

      // device to host
      if (meta_wr_valid && !(meta_wr_valid_q && !meta_wr_ready_q)) meta_presented++;
      meta_wr_valid_q <= meta_wr_valid;
      meta_wr_ready_q <= meta_wr_ready;
      if (meta_wr_valid && meta_wr_ready) begin
        if (exp_meta.size() == 0) begin
          check("metadata write expected", 0, 1);
        end else begin
          meta_write_t expected;
          logic [2*HOST_DATA_W-1:0] flat;
          expected = exp_meta.pop_front();
          flat = meta_wr.data;
          check("metadata write tag", meta_wr.tag, expected.tag);
          check("metadata write address", meta_wr.addr, expected.addr);
          check("metadata write length", meta_wr.length, expected.length);
          for (int i = 0; i < expected.length && i < expected.bytes.size(); i++) begin
            check($sformatf("metadata write byte %0d", i),
                  flat[8*(int'(expected.addr[5:0])+i)+:8], expected.bytes[i]);
          end
          meta_written++;
        end
      end
      if (d2h_out_valid && d2h_out_ready) begin
        if (exp_d2h.size() == 0) begin
          check("d2h beat expected", 0, 1);
        end else begin
          compare_beat("d2h", d2h_out, exp_d2h.pop_front());
          d2h_inside[d2h_out.tag]--;
          if (d2h_out.last && exp_meta_due.size() != 0) begin
            check("metadata write presented by the packet end", meta_presented >=
                  exp_meta_due.pop_front(), 1);
          end
        end
      end

      // errors
      if (err_valid) begin
        errs_seen++;
        check("err expected for the tag", exp_err.exists(err.tag), 1);
        if (exp_err.exists(err.tag)) begin
          check("err status", err.sc, exp_err[err.tag]);
          exp_err.delete(err.tag);
        end
      end
      if (rd_err_valid) begin
        check("rd_err expected for the tag", exp_rd_err.exists(rd_err_tag), 1);
        exp_rd_err.delete(rd_err_tag);
      end
    end
  end
