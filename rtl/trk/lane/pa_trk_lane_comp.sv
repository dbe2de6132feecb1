// ============================================================================
// pa_trk_lane_comp.sv : chip supply of one code component
// ============================================================================

module pa_trk_lane_comp
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Load and start
    input logic                              load,
    input pa_trk_lane_comp_t                 restore,
    input logic                              start,
    input logic                              start_memory,
    input logic                              start_sec,
    input logic              [   LFSR_W-1:0] start_init_a,
    input logic              [   LFSR_W-1:0] start_init_b,
    input logic              [SEC_IDX_W-1:0] start_sec_index,

    // Loaded channel
    input logic                                     enable,
    input pa_trk_lane_code_cfg_t                    cfg,
    input logic                  [      CHIP_W-1:0] code_len_m1,
    input pa_trk_family_t        [NUM_FAMILIES-1:0] families,
    input logic                                     active,

    // Lead position
    input logic              lead_adv,
    input logic [CHIP_W-1:0] lead_index,
    input logic              lead_last,
    input logic              word_end,
    input logic              entering_last,

    // Fetches
    input  logic                   fetch_open,
    input  logic                   fetch_close,
    output logic                   word_req,
    output logic [CODE_ADDR_W-1:0] word_addr,
    input  logic                   word_gnt,
    input  logic                   word_rvalid,
    output logic                   sec_req,
    output logic [CODE_ADDR_W-1:0] sec_addr,
    input  logic                   sec_gnt,
    input  logic                   sec_rvalid,
    input  logic [     WORD_W-1:0] rdata,

    // Chips of the prompt and its neighbours
    output logic              chip_prev,
    output logic              chip_cur,
    output logic              chip_next,
    output logic              start_ready,
    output pa_trk_lane_comp_t state
);

  // --------------------------------------------------------------------------
  // Code family
  // --------------------------------------------------------------------------
  pa_trk_family_t              family;
  logic           [LFSR_W-1:0] stage_mask;
  logic           [LFSR_W-1:0] taps_a_q;
  logic           [LFSR_W-1:0] taps_b_q;
  logic           [LFSR_W-1:0] top_q;
  logic           [LFSR_W-1:0] short_a_q;

  assign family     = families[cfg.family];
  assign stage_mask = LFSR_W'((32'd1 << family.stages) - 32'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taps_a_q  <= '0;
      taps_b_q  <= '0;
      top_q     <= '0;
      short_a_q <= '0;
    end else begin
      taps_a_q  <= family.taps_a & stage_mask;
      taps_b_q  <= family.taps_b & stage_mask;
      top_q     <= stage_mask & ~(stage_mask >> 1);
      short_a_q <= family.short_a;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic                 chip_prev_q;
  logic                 chip_cur_q;
  logic                 chip_next_q;
  logic [   LFSR_W-1:0] gen_a_q;
  logic [   LFSR_W-1:0] gen_b_q;
  logic [   LFSR_W-1:0] a_count_q;
  logic [   LFSR_W-1:0] a_count_next_q;
  logic                 a_last_q;
  logic [   WORD_W-1:0] word_cur_q;
  logic [   WORD_W-1:0] word_next_q;
  logic [   WORD_W-1:0] word_first_q;
  logic                 sec_cur_q;
  logic                 sec_next_q;
  logic [SEC_IDX_W-1:0] sec_index_q;
  logic                 first_valid_q;
  logic                 last_valid_q;
  logic                 next_valid_q;
  logic                 sec_prev_valid_q;
  logic                 sec_cur_valid_q;
  logic                 sec_next_valid_q;

  logic                 memory_on;
  logic                 sec_on;

  assign memory_on = enable && cfg.memory;
  assign sec_on    = enable && cfg.sec_len != '0;

  // --------------------------------------------------------------------------
  // Lead chip
  // --------------------------------------------------------------------------
  logic [LFSR_W-1:0] step_a;
  logic [LFSR_W-1:0] step_b;
  logic              generator_bit;
  logic              code_bit;
  logic              lead_chip;

  assign step_a        = {gen_a_q[LFSR_W-2:0], ^(gen_a_q & taps_a_q)};
  assign step_b        = {gen_b_q[LFSR_W-2:0], ^(gen_b_q & taps_b_q)};
  assign generator_bit = (|(gen_a_q & top_q)) ^ (|(gen_b_q & top_q));
  assign code_bit      = cfg.memory ? word_cur_q[lead_index[BIT_W-1:0]] : generator_bit;
  assign lead_chip     = code_bit ^ sec_cur_q;

  // The short-cycle flag and the next count lag the count by one cycle,
  // which the spacing of lead steps allows.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_last_q       <= 1'b0;
      a_count_next_q <= '0;
    end else begin
      a_last_q       <= short_a_q != '0 && a_count_q + LFSR_W'(1) == short_a_q;
      a_count_next_q <= a_count_q + LFSR_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Secondary indices
  // --------------------------------------------------------------------------
  logic [SEC_IDX_W-1:0] sec_index_prev;
  logic [SEC_IDX_W-1:0] sec_index_next;
  logic [SEC_IDX_W-1:0] sec_index_last;

  assign sec_index_last = SEC_IDX_W'(cfg.sec_len - SEC_LEN_W'(1));
  assign sec_index_next = (sec_index_q == sec_index_last) ? '0 : sec_index_q + SEC_IDX_W'(1);
  assign sec_index_prev = (sec_index_q == '0) ? sec_index_last : sec_index_q - SEC_IDX_W'(1);

  // --------------------------------------------------------------------------
  // Fetch sources
  // --------------------------------------------------------------------------
  logic [FETCH_DESTS-1:0]                  word_need;
  logic [FETCH_DESTS-1:0][CODE_ADDR_W-1:0] word_dest_addr;
  logic                                    word_ret;
  logic [FETCH_DESTS-1:0]                  word_ret_dest;
  logic [FETCH_DESTS-1:0]                  sec_need;
  logic [FETCH_DESTS-1:0][CODE_ADDR_W-1:0] sec_dest_addr;
  logic                                    sec_ret;
  logic [FETCH_DESTS-1:0]                  sec_ret_dest;
  logic [ WORD_IDX_W-1:0]                  lead_word;
  logic [ WORD_IDX_W-1:0]                  last_word;

  assign lead_word = lead_index[CHIP_W-1:BIT_W];
  assign last_word = code_len_m1[CHIP_W-1:BIT_W];

  always_comb begin
    word_need                  = '0;
    word_need[WORD_FIRST]      = !first_valid_q;
    word_need[WORD_LAST]       = !last_valid_q;
    word_need[WORD_NEXT]       = !next_valid_q;
    word_need                  = (active && memory_on) ? word_need : '0;
    word_dest_addr[WORD_FIRST] = cfg.base;
    word_dest_addr[WORD_LAST]  = cfg.base + CODE_ADDR_W'(last_word);
    word_dest_addr[WORD_NEXT]  = cfg.base + CODE_ADDR_W'(lead_word) + CODE_ADDR_W'(1);
  end

  always_comb begin
    sec_need                = '0;
    sec_need[SEC_PREV]      = !sec_prev_valid_q;
    sec_need[SEC_CUR]       = !sec_cur_valid_q;
    sec_need[SEC_NEXT]      = !sec_next_valid_q;
    sec_need                = (active && sec_on) ? sec_need : '0;
    sec_dest_addr[SEC_PREV] = cfg.sec_base + CODE_ADDR_W'(sec_index_prev[SEC_IDX_W-1:BIT_W]);
    sec_dest_addr[SEC_CUR]  = cfg.sec_base + CODE_ADDR_W'(sec_index_q[SEC_IDX_W-1:BIT_W]);
    sec_dest_addr[SEC_NEXT] = cfg.sec_base + CODE_ADDR_W'(sec_index_next[SEC_IDX_W-1:BIT_W]);
  end

  pa_trk_lane_fetch u_word_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (fetch_open),
      .close    (fetch_close),
      .need     (word_need),
      .dest_addr(word_dest_addr),
      .req      (word_req),
      .addr     (word_addr),
      .gnt      (word_gnt),
      .rvalid   (word_rvalid),
      .ret_valid(word_ret),
      .ret_dest (word_ret_dest)
  );

  pa_trk_lane_fetch u_sec_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (fetch_open),
      .close    (fetch_close),
      .need     (sec_need),
      .dest_addr(sec_dest_addr),
      .req      (sec_req),
      .addr     (sec_addr),
      .gnt      (sec_gnt),
      .rvalid   (sec_rvalid),
      .ret_valid(sec_ret),
      .ret_dest (sec_ret_dest)
  );

  // --------------------------------------------------------------------------
  // Returned bits
  // --------------------------------------------------------------------------
  logic last_bit;
  logic sec_prev_bit;
  logic sec_cur_bit;
  logic sec_next_bit;

  assign last_bit     = rdata[code_len_m1[BIT_W-1:0]];
  assign sec_prev_bit = rdata[sec_index_prev[BIT_W-1:0]];
  assign sec_cur_bit  = rdata[sec_index_q[BIT_W-1:0]];
  assign sec_next_bit = rdata[sec_index_next[BIT_W-1:0]];

  // --------------------------------------------------------------------------
  // Chips
  // --------------------------------------------------------------------------
  // Before the start the next chip collects chip L - 1 and the secondary
  // chip of epoch -1, and two lead steps then move it to the previous chip.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip_prev_q <= 1'b0;
      chip_cur_q  <= 1'b0;
      chip_next_q <= 1'b0;
    end else if (load) begin
      chip_prev_q <= start ? 1'b0 : restore.chip_prev;
      chip_cur_q  <= start ? 1'b0 : restore.chip_cur;
      chip_next_q <= start ? 1'b0 : restore.chip_next;
    end else begin
      if (lead_adv) begin
        chip_prev_q <= chip_cur_q;
        chip_cur_q  <= chip_next_q;
        chip_next_q <= lead_chip;
      end
      if (word_ret && word_ret_dest[WORD_LAST]) begin
        chip_next_q <= chip_next_q ^ last_bit;
      end
      if (sec_ret && sec_ret_dest[SEC_PREV]) begin
        chip_next_q <= chip_next_q ^ sec_prev_bit;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Generator
  // --------------------------------------------------------------------------
  // Register A returns to INIT_A after SHORT_A steps, and both registers
  // return to their initial states at every epoch.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_a_q   <= '0;
      gen_b_q   <= '0;
      a_count_q <= '0;
    end else if (load) begin
      gen_a_q   <= start ? start_init_a : restore.code_store[0+:LFSR_W];
      gen_b_q   <= start ? start_init_b : restore.code_store[LFSR_W+:LFSR_W];
      a_count_q <= start ? '0 : restore.code_store[2*LFSR_W+:LFSR_W];
    end else if (lead_adv) begin
      if (lead_last) begin
        gen_a_q   <= cfg.init_a;
        gen_b_q   <= cfg.init_b;
        a_count_q <= '0;
      end else begin
        gen_b_q   <= step_b;
        gen_a_q   <= a_last_q ? cfg.init_a : step_a;
        a_count_q <= a_last_q ? '0 : a_count_next_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Memory words
  // --------------------------------------------------------------------------
  // The first word stays loaded, so the wrap from the last word, which may
  // hold only a few chips, never waits for a fetch.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_cur_q   <= '0;
      word_next_q  <= '0;
      word_first_q <= '0;
    end else if (load) begin
      word_cur_q   <= start ? '0 : restore.code_store[0+:WORD_W];
      word_next_q  <= start ? '0 : restore.code_store[WORD_W+:WORD_W];
      word_first_q <= start ? '0 : restore.code_store[2*WORD_W+:WORD_W];
    end else begin
      if (lead_adv && lead_last) begin
        word_cur_q <= word_first_q;
      end else if (lead_adv && word_end) begin
        word_cur_q <= word_next_q;
        if (entering_last) begin
          word_next_q <= word_first_q;
        end
      end
      if (word_ret && word_ret_dest[WORD_FIRST]) begin
        word_first_q <= rdata;
        word_cur_q   <= rdata;
      end
      if (word_ret && word_ret_dest[WORD_NEXT]) begin
        word_next_q <= rdata;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Secondary chips
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_cur_q   <= 1'b0;
      sec_next_q  <= 1'b0;
      sec_index_q <= '0;
    end else if (load) begin
      sec_cur_q   <= start ? 1'b0 : restore.sec_cur;
      sec_next_q  <= start ? 1'b0 : restore.sec_next;
      sec_index_q <= start ? start_sec_index : restore.sec_index;
    end else begin
      if (lead_adv && lead_last && sec_on) begin
        sec_cur_q   <= sec_next_q;
        sec_index_q <= sec_index_next;
      end
      if (sec_ret && sec_ret_dest[SEC_CUR]) begin
        sec_cur_q <= sec_cur_bit;
      end
      if (sec_ret && sec_ret_dest[SEC_NEXT]) begin
        sec_next_q <= sec_next_bit;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Valid words and chips
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid_q    <= 1'b0;
      last_valid_q     <= 1'b0;
      next_valid_q     <= 1'b0;
      sec_prev_valid_q <= 1'b0;
      sec_cur_valid_q  <= 1'b0;
      sec_next_valid_q <= 1'b0;
    end else if (load) begin
      first_valid_q    <= start ? !start_memory : restore.first_valid;
      last_valid_q     <= start ? !start_memory : restore.last_valid;
      next_valid_q     <= start ? !start_memory : restore.next_valid;
      sec_prev_valid_q <= start ? !start_sec : restore.sec_prev_valid;
      sec_cur_valid_q  <= start ? !start_sec : restore.sec_cur_valid;
      sec_next_valid_q <= start ? !start_sec : restore.sec_next_valid;
    end else begin
      if (lead_adv && memory_on && (lead_last || (word_end && !entering_last))) begin
        next_valid_q <= 1'b0;
      end
      if (lead_adv && lead_last && sec_on) begin
        sec_next_valid_q <= 1'b0;
      end
      if (word_ret) begin
        first_valid_q <= first_valid_q || word_ret_dest[WORD_FIRST];
        last_valid_q  <= last_valid_q || word_ret_dest[WORD_LAST];
        next_valid_q  <= next_valid_q || word_ret_dest[WORD_NEXT];
      end
      if (sec_ret) begin
        sec_prev_valid_q <= sec_prev_valid_q || sec_ret_dest[SEC_PREV];
        sec_cur_valid_q  <= sec_cur_valid_q || sec_ret_dest[SEC_CUR];
        sec_next_valid_q <= sec_next_valid_q || sec_ret_dest[SEC_NEXT];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign chip_prev   = chip_prev_q;
  assign chip_cur    = chip_cur_q;
  assign chip_next   = chip_next_q;
  assign start_ready = first_valid_q && last_valid_q && sec_prev_valid_q && sec_cur_valid_q;

  always_comb begin
    state = '0;
    state.chip_prev = chip_prev_q;
    state.chip_cur = chip_cur_q;
    state.chip_next = chip_next_q;
    state.sec_cur = sec_cur_q;
    state.sec_next = sec_next_q;
    state.sec_index = sec_index_q;
    state.first_valid = first_valid_q;
    state.last_valid = last_valid_q;
    state.next_valid = next_valid_q;
    state.sec_prev_valid = sec_prev_valid_q;
    state.sec_cur_valid = sec_cur_valid_q;
    state.sec_next_valid = sec_next_valid_q;
    state.code_store     = cfg.memory ? {word_first_q, word_next_q, word_cur_q} :
        CODE_STORE_W'({a_count_q, gen_b_q, gen_a_q});
  end

endmodule
