module nzc_ctx_bank
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS
) (
    input logic clk,
    input logic rst_n,

    // engines
    input  logic         [NZC_NUM_ENGINES-1:0] engine_bank_req_valid,
    input  nzc_ctx_req_t [NZC_NUM_ENGINES-1:0] engine_bank_req,
    output logic         [NZC_NUM_ENGINES-1:0] bank_engine_req_ready,
    output logic         [NZC_NUM_ENGINES-1:0] bank_engine_rsp_valid,
    output nzc_ctx_rsp_t [NZC_NUM_ENGINES-1:0] bank_engine_rsp,

    // copy selects
    input logic [NZC_NUM_CARRIERS-1:0] ctrl_bank_select,

    // register operation
    input  logic                        ctrl_bank_reg_start,
    input  logic                        ctrl_bank_reg_write,
    input  logic [   NZC_CARRIER_W-1:0] ctrl_bank_reg_carrier,
    input  logic                        ctrl_bank_reg_copy,
    input  logic [                 3:0] ctrl_bank_reg_word,
    input  logic                        ctrl_bank_reg_half,
    input  logic [                31:0] ctrl_bank_reg_wdata,
    input  logic [                 3:0] ctrl_bank_reg_strb,
    input  logic [NZC_NUM_CARRIERS-1:0] ctrl_bank_reg_flip,
    output logic                        bank_ctrl_reg_done,
    output logic [                31:0] bank_ctrl_reg_rdata,
    output logic                        bank_ctrl_reg_err,

    // copy-back
    input  logic                     ctrl_bank_copy_start,
    input  logic                     ctrl_bank_copy_abort,
    input  logic [NZC_CARRIER_W-1:0] ctrl_bank_copy_carrier,
    input  logic                     ctrl_bank_copy_source,
    output logic                     bank_ctrl_copy_done,

    // decode events
    output logic                     bank_ctrl_evt_valid,
    output logic [NZC_CARRIER_W-1:0] bank_ctrl_evt_carrier,
    output logic                     bank_ctrl_evt_sbe,
    output logic                     bank_ctrl_evt_dbe,
    output logic                     bank_ctrl_evt_cfg_error,
    output logic                     bank_ctrl_evt_state_error,

    output logic bank_ctrl_init_done
);

  localparam int unsigned CARRIER_WORDS = 2 * NZC_CTX_CFG_WORDS + NZC_CTX_STATE_WORDS;
  localparam int unsigned DEPTH = NZC_NUM_CARRIERS * CARRIER_WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned GUARD = NZC_JOB_SWAP;
  localparam int unsigned GUARD_W = $clog2(GUARD + 1);
  localparam int unsigned DATA_W = NZC_CTX_WORD_W;
  localparam int unsigned CODE_W = NZC_CTX_CODE_W;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam int unsigned INDEX_W = NZC_NUM_CARRIERS > 1 ? $clog2(NZC_NUM_CARRIERS) : 1;

  typedef enum logic [2:0] {
    SRC_ENGINE0 = 3'd0,
    SRC_ENGINE1 = 3'd1,
    SRC_REG = 3'd2,
    SRC_WRITEBACK = 3'd3,
    SRC_COPY = 3'd4,
    SRC_INIT = 3'd5
  } src_e;

  typedef struct packed {
    src_e src;
    logic [NZC_CARRIER_W-1:0] carrier;
    logic cfg;
    logic [ADDR_W-1:0] addr;
  } tag_t;

  typedef struct packed {
    logic perform;
    logic write;
    logic [NZC_CARRIER_W-1:0] carrier;
    logic cfg;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
  } engine_slot_t;

  typedef enum logic [1:0] {
    REG_IDLE  = 2'd0,
    REG_READ  = 2'd1,
    REG_WAIT  = 2'd2,
    REG_WRITE = 2'd3
  } reg_state_e;

  typedef enum logic [1:0] {
    COPY_IDLE  = 2'd0,
    COPY_READ  = 2'd1,
    COPY_WAIT  = 2'd2,
    COPY_WRITE = 2'd3
  } copy_state_e;

  function automatic logic [ADDR_W-1:0] word_addr(input logic [NZC_CARRIER_W-1:0] carrier,
                                                  input logic [5:0] offset);
    return ADDR_W'({carrier, offset});
  endfunction

  // initialization sweep
  logic init_active_q;
  logic [ADDR_W-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_addr_q   <= '0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == LAST_ADDR) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign bank_ctrl_init_done = !init_active_q;

  // requester state
  reg_state_e reg_state_q;
  logic reg_write_q;
  logic [NZC_CARRIER_W-1:0] reg_carrier_q;
  logic [ADDR_W-1:0] reg_addr_q;
  logic reg_half_q;
  logic [31:0] reg_wdata_q;
  logic [3:0] reg_strb_q;
  logic [DATA_W-1:0] reg_merged_q;

  copy_state_e copy_state_q;
  logic [NZC_CARRIER_W-1:0] copy_carrier_q;
  logic copy_source_q;
  logic [3:0] copy_word_q;
  logic [1:0] copy_wait_q;
  logic [DATA_W-1:0] copy_data_q;

  logic writeback_valid_q;
  logic [ADDR_W-1:0] writeback_addr_q;
  logic [DATA_W-1:0] writeback_data_q;

  logic [GUARD_W-1:0] guard_q;

  // engine requests, taken in the acceptance cycle or held for the next free slot
  engine_slot_t [NZC_NUM_ENGINES-1:0] engine_live;
  engine_slot_t [NZC_NUM_ENGINES-1:0] hold_q;
  logic [NZC_NUM_ENGINES-1:0] hold_valid_q;
  logic hold_older_q;
  logic [NZC_NUM_ENGINES-1:0] hold_load;
  logic [NZC_NUM_ENGINES-1:0] engine_ready;
  logic [NZC_NUM_ENGINES-1:0] engine_accept;

  for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_live
    nzc_ctx_req_t req;
    logic [5:0] offset;

    assign req = engine_bank_req[engine];

    // the copy select is read in the acceptance cycle
    always_comb begin
      if (req.region == NZC_CTX_STATE) begin
        offset = {1'b1, req.word};
      end else begin
        offset = {1'b0, ctrl_bank_select[INDEX_W'(req.carrier)], req.word[3:0]};
      end
    end

    // configuration is never written by an engine
    assign engine_live[engine] = '{
            perform: !(req.write && req.region == NZC_CTX_CFG),
            write: req.write,
            carrier: req.carrier,
            cfg: req.region == NZC_CTX_CFG,
            addr: word_addr(req.carrier, offset),
            wdata: req.wdata
        };
  end

  // ready comes from flops only
  assign engine_ready = {NZC_NUM_ENGINES{!init_active_q}} & ~hold_valid_q;
  assign engine_accept = engine_bank_req_valid & engine_ready;
  assign bank_engine_req_ready = engine_ready;

  // slot arbitration
  logic reg_want;
  logic writeback_want;
  logic copy_want;
  logic background_want;
  logic guard_expired;
  logic engine_slot;
  logic [NZC_NUM_ENGINES-1:0] hold_win;
  logic [NZC_NUM_ENGINES-1:0] live_win;
  logic engine0_win;
  logic engine1_win;
  logic background_slot;
  logic reg_win;
  logic writeback_win;
  logic copy_win;

  assign reg_want = reg_state_q == REG_READ || reg_state_q == REG_WRITE;
  assign writeback_want = writeback_valid_q;
  assign copy_want = copy_state_q == COPY_READ || copy_state_q == COPY_WRITE;
  assign background_want = reg_want || writeback_want || copy_want;
  assign guard_expired = guard_q == GUARD_W'(GUARD) && background_want;

  // held requests go first and the older of two goes first, so no request waits behind a newer one
  assign engine_slot = !init_active_q && !guard_expired;
  assign hold_win[0] = engine_slot && hold_valid_q[0] && !(hold_valid_q[1] && hold_older_q);
  assign hold_win[1] = engine_slot && hold_valid_q[1] && !(hold_valid_q[0] && !hold_older_q);
  assign live_win[0] = engine_slot && !(|hold_valid_q) && engine_accept[0];
  assign live_win[1] = engine_slot && !(|hold_valid_q) && !engine_accept[0] && engine_accept[1];
  assign engine0_win = hold_win[0] || live_win[0];
  assign engine1_win = hold_win[1] || live_win[1];
  assign background_slot = !init_active_q && (guard_expired || !(|{hold_valid_q, engine_accept}));
  assign reg_win = background_slot && reg_want;
  assign writeback_win = background_slot && !reg_want && writeback_want;
  assign copy_win = background_slot && !reg_want && !writeback_want && copy_want;

  assign hold_load = engine_accept & ~live_win;

  // hold_older_q names the engine whose held request came first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      hold_older_q <= 1'b0;
    end else begin
      hold_valid_q <= (hold_valid_q & ~hold_win) | hold_load;
      if (hold_load[0]) begin
        hold_older_q <= 1'b1;
      end else if (hold_load[1]) begin
        hold_older_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned engine = 0; engine < NZC_NUM_ENGINES; engine++) begin
      if (hold_load[engine]) begin
        hold_q[engine] <= engine_live[engine];
      end
    end
  end

  // starvation guard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (!background_want || reg_win || writeback_win || copy_win) begin
      guard_q <= '0;
    end else if ((engine0_win || engine1_win) && guard_q != GUARD_W'(GUARD)) begin
      guard_q <= guard_q + 1'b1;
    end
  end

  // slot request
  logic slot_valid;
  logic slot_write;
  logic [ADDR_W-1:0] slot_addr;
  logic [DATA_W-1:0] slot_data;
  tag_t slot_tag;
  logic [CODE_W-1:0] slot_code;
  engine_slot_t engine_req;

  always_comb begin
    if (hold_win[0]) begin
      engine_req = hold_q[0];
    end else if (hold_win[1]) begin
      engine_req = hold_q[1];
    end else if (live_win[0]) begin
      engine_req = engine_live[0];
    end else begin
      engine_req = engine_live[1];
    end
  end

  always_comb begin
    slot_valid = 1'b0;
    slot_write = 1'b0;
    slot_addr  = '0;
    slot_data  = '0;
    slot_tag   = '{src: SRC_INIT, carrier: '0, cfg: 1'b0, addr: '0};
    if (init_active_q) begin
      slot_valid = 1'b1;
      slot_write = 1'b1;
      slot_addr  = init_addr_q;
    end else if (engine0_win || engine1_win) begin
      slot_valid = engine_req.perform;
      slot_write = engine_req.write;
      slot_addr = engine_req.addr;
      slot_data = engine_req.wdata;
      slot_tag.src = engine0_win ? SRC_ENGINE0 : SRC_ENGINE1;
      slot_tag.carrier = engine_req.carrier;
      slot_tag.cfg = engine_req.cfg;
    end else if (reg_win) begin
      slot_valid = 1'b1;
      slot_write = reg_state_q == REG_WRITE;
      slot_addr = reg_addr_q;
      slot_data = reg_merged_q;
      slot_tag.src = SRC_REG;
      slot_tag.carrier = reg_carrier_q;
      slot_tag.cfg = 1'b1;
    end else if (writeback_win) begin
      slot_valid = 1'b1;
      slot_write = 1'b1;
      slot_addr = writeback_addr_q;
      slot_data = writeback_data_q;
      slot_tag.src = SRC_WRITEBACK;
    end else if (copy_win) begin
      slot_valid = 1'b1;
      slot_write = copy_state_q == COPY_WRITE;
      slot_addr = word_addr(copy_carrier_q,
                            {1'b0, copy_source_q ^ (copy_state_q == COPY_WRITE), copy_word_q});
      slot_data = copy_data_q;
      slot_tag.src = SRC_COPY;
      slot_tag.carrier = copy_carrier_q;
      slot_tag.cfg = 1'b1;
    end
    slot_tag.addr = slot_addr;
  end

  nzc_secded_enc u_enc (
      .enc_data(slot_data),
      .enc_code(slot_code)
  );

  // ram access
  logic ram_valid_s1;
  logic ram_write_s1;
  logic [ADDR_W-1:0] ram_addr_s1;
  logic [CODE_W-1:0] ram_code_s1;
  tag_t tag_s1;
  logic [CODE_W-1:0] ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_valid_s1 <= 1'b0;
    end else begin
      ram_valid_s1 <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      ram_write_s1 <= slot_write;
      ram_addr_s1  <= slot_addr;
      ram_code_s1  <= slot_code;
      tag_s1       <= slot_tag;
    end
  end

  nzc_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk      (clk),
      .ram_req  (ram_valid_s1),
      .ram_we   (ram_write_s1),
      .ram_addr (ram_addr_s1),
      .ram_wdata(ram_code_s1),
      .ram_rdata(ram_rdata)
  );

  // decode
  logic read_valid_s2;
  tag_t tag_s2;
  logic [DATA_W-1:0] dec_data;
  logic dec_sbe;
  logic dec_dbe;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NZC_CTX_CODE_W-NZC_CTX_WORD_W-1:0] dec_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s2 <= ram_valid_s1 && !ram_write_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_valid_s1 && !ram_write_s1) begin
      tag_s2 <= tag_s1;
    end
  end

  nzc_secded_dec u_dec (
      .dec_code    (ram_rdata),
      .dec_data    (dec_data),
      .dec_sbe     (dec_sbe),
      .dec_dbe     (dec_dbe),
      .dec_syndrome(dec_syndrome)
  );

  logic read_valid_s3;
  tag_t tag_s3;
  logic [DATA_W-1:0] data_s3;
  logic sbe_s3;
  logic dbe_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s3 <= 1'b0;
      sbe_s3 <= 1'b0;
      dbe_s3 <= 1'b0;
    end else begin
      read_valid_s3 <= read_valid_s2;
      if (read_valid_s2) begin
        sbe_s3 <= dec_sbe;
        dbe_s3 <= dec_dbe;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s2) begin
      tag_s3  <= tag_s2;
      data_s3 <= dec_data;
    end
  end

  // engine responses
  for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_rsp
    assign bank_engine_rsp_valid[engine] = read_valid_s3 && tag_s3.src == src_e'(engine);
    assign bank_engine_rsp[engine] = '{rdata: data_s3, sbe: sbe_s3, dbe: dbe_s3};
  end

  // decode events
  logic engine_read_s3;

  assign engine_read_s3 = tag_s3.src == SRC_ENGINE0 || tag_s3.src == SRC_ENGINE1;
  assign bank_ctrl_evt_valid = read_valid_s3 && (sbe_s3 || dbe_s3);
  assign bank_ctrl_evt_carrier = tag_s3.carrier;
  assign bank_ctrl_evt_sbe = sbe_s3;
  assign bank_ctrl_evt_dbe = dbe_s3;
  assign bank_ctrl_evt_cfg_error = read_valid_s3 && dbe_s3 &&
      ((engine_read_s3 && tag_s3.cfg) || tag_s3.src == SRC_COPY);
  assign bank_ctrl_evt_state_error = read_valid_s3 && dbe_s3 && engine_read_s3 && !tag_s3.cfg;

  // register operation
  logic reg_data_s3;
  logic [31:0] reg_half_s3;
  logic [DATA_W-1:0] reg_merge_s3;

  assign reg_data_s3 = reg_state_q == REG_WAIT && read_valid_s3 && tag_s3.src == SRC_REG;
  assign reg_half_s3 = reg_half_q ? data_s3[63:32] : data_s3[31:0];

  always_comb begin
    reg_merge_s3 = data_s3;
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      if (reg_strb_q[byte_index]) begin
        reg_merge_s3[{reg_half_q, 5'(byte_index*8)}+:8] = reg_wdata_q[byte_index*8+:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_state_q <= REG_IDLE;
      bank_ctrl_reg_done <= 1'b0;
      bank_ctrl_reg_err <= 1'b0;
    end else begin
      bank_ctrl_reg_done <= 1'b0;
      case (reg_state_q)
        REG_IDLE: begin
          if (ctrl_bank_reg_start) begin
            reg_state_q <= REG_READ;
          end
        end
        REG_READ: begin
          if (reg_win) begin
            reg_state_q <= REG_WAIT;
          end
        end
        REG_WAIT: begin
          if (reg_data_s3) begin
            bank_ctrl_reg_err <= dbe_s3;
            if (reg_write_q || (sbe_s3 && !ctrl_bank_reg_flip[INDEX_W'(reg_carrier_q)])) begin
              reg_state_q <= REG_WRITE;
            end else begin
              reg_state_q <= REG_IDLE;
              bank_ctrl_reg_done <= 1'b1;
            end
          end
        end
        default: begin
          if (reg_win) begin
            reg_state_q <= REG_IDLE;
            bank_ctrl_reg_done <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_bank_reg_start && reg_state_q == REG_IDLE) begin
      reg_write_q <= ctrl_bank_reg_write;
      reg_carrier_q <= ctrl_bank_reg_carrier;
      reg_addr_q <= word_addr(
          ctrl_bank_reg_carrier, {1'b0, ctrl_bank_reg_copy, ctrl_bank_reg_word}
      );
      reg_half_q <= ctrl_bank_reg_half;
      reg_wdata_q <= ctrl_bank_reg_wdata;
      reg_strb_q <= ctrl_bank_reg_strb;
    end
    if (reg_data_s3) begin
      bank_ctrl_reg_rdata <= reg_half_s3;
      reg_merged_q <= reg_write_q ? reg_merge_s3 : data_s3;
    end
  end

  // copy-back
  logic copy_data_s3;

  assign copy_data_s3 = copy_state_q == COPY_WAIT && copy_wait_q == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_state_q <= COPY_IDLE;
      copy_word_q <= '0;
      copy_wait_q <= '0;
      bank_ctrl_copy_done <= 1'b0;
    end else begin
      bank_ctrl_copy_done <= 1'b0;
      if (ctrl_bank_copy_abort) begin
        copy_state_q <= COPY_IDLE;
      end else begin
        case (copy_state_q)
          COPY_IDLE: begin
            if (ctrl_bank_copy_start) begin
              copy_state_q <= COPY_READ;
              copy_word_q  <= '0;
            end
          end
          COPY_READ: begin
            if (copy_win) begin
              copy_state_q <= COPY_WAIT;
              copy_wait_q  <= 2'd2;
            end
          end
          COPY_WAIT: begin
            // fixed latency, so a response of an aborted copy is never taken
            copy_wait_q <= copy_wait_q - 1'b1;
            if (copy_data_s3) begin
              copy_state_q <= COPY_WRITE;
            end
          end
          default: begin
            if (copy_win) begin
              copy_word_q <= copy_word_q + 1'b1;
              if (copy_word_q == 4'd15) begin
                copy_state_q <= COPY_IDLE;
                bank_ctrl_copy_done <= 1'b1;
              end else begin
                copy_state_q <= COPY_READ;
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_bank_copy_start && copy_state_q == COPY_IDLE) begin
      copy_carrier_q <= ctrl_bank_copy_carrier;
      copy_source_q  <= ctrl_bank_copy_source;
    end
    if (copy_data_s3) begin
      copy_data_q <= data_s3;
    end
  end

  // write-back of corrected configuration words
  logic writeback_load;

  assign writeback_load = read_valid_s3 && sbe_s3 &&
      ((engine_read_s3 && tag_s3.cfg) || (tag_s3.src == SRC_COPY && copy_data_s3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_valid_q <= 1'b0;
    end else if (writeback_load && (!writeback_valid_q || writeback_win)) begin
      writeback_valid_q <= 1'b1;
    end else if (writeback_win) begin
      writeback_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_load && (!writeback_valid_q || writeback_win)) begin
      writeback_addr_q <= tag_s3.addr;
      writeback_data_q <= data_s3;
    end
  end

endmodule
