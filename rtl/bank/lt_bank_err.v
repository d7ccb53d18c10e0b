// Bank error event queue

module lt_bank_err (
    clk,
    rst_n,
    tp_err_valid_t4,
    tp_err_set_t4,
    tp_err_tag_sbe_t4,
    tp_err_tag_dbe_t4,
    tp_err_dir_sbe_t4,
    tp_err_dir_dbe_t4,
    tp_err_tag_syn_t4,
    tp_err_dir_syn_t4,
    ev_err_valid,
    ev_err_class,
    ev_err_syndrome,
    dat_err_valid,
    dat_err_set,
    dat_err_way,
    dat_err_sbe,
    dat_err_dbe,
    dat_err_syndrome,
    dat_err_recovered,
    tp_pay_err_valid_t5,
    tp_pay_err_set_t5,
    tp_pay_err_sbe_t5,
    tp_pay_err_dbe_t5,
    tp_pay_err_syn_t5,
    pipe_count,
    dat_reads_pending,
    err_pass_room,
    bk_err_valid,
    bk_err_ready,
    bk_err_class,
    bk_err_array,
    bk_err_set,
    bk_err_way,
    bk_err_word,
    bk_err_syndrome
);
  parameter NUM_CORES = 4;
  parameter NUM_WAYS = 16;
  parameter NUM_BANKS = 4;
  parameter SETS_PER_BANK = 512;
  parameter MSHRS_PER_BANK = 12;
  parameter PA_WIDTH = 44;
  parameter PIPE_STAGES = 4;
  parameter READS_W = 4;
  parameter PASS_DEPTH = PIPE_STAGES + 2;
  parameter DATA_DEPTH = 11;
  parameter PAY_DEPTH = PIPE_STAGES + 2;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define more than the error queue uses.
  `include "lt_defs.vh"
  `include "lt_params.vh"
  `include "lt_bank.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SYN_W = 8;
  localparam PASS_PTR_W = lt_index_bits(PASS_DEPTH);
  localparam DATA_PTR_W = lt_index_bits(DATA_DEPTH);
  localparam PASS_CNT_W = lt_index_bits(PASS_DEPTH + 1);
  localparam DATA_CNT_W = lt_index_bits(DATA_DEPTH + 1);
  localparam PAY_PTR_W = lt_index_bits(PAY_DEPTH);
  localparam PAY_CNT_W = lt_index_bits(PAY_DEPTH + 1);
  localparam PIPE_CNT_W = lt_index_bits(PIPE_STAGES + 1);
  localparam TAG_SYN_ROW_W = NUM_WAYS * TAG_ECC_W;
  localparam DIR_SYN_ROW_W = NUM_WAYS * DIR_ECC_W;
  localparam DATA_SYN_ROW_W = LINE_WORDS * DATA_WORD_ECC_W;
  localparam PAY_SYN_ROW_W = LINE_WORDS * PAYLOAD_WORD_ECC_W;
  localparam integer PASS_LAST_I = PASS_DEPTH - 1;
  localparam integer DATA_LAST_I = DATA_DEPTH - 1;
  localparam integer PASS_FULL_I = PASS_DEPTH;
  localparam integer DATA_FULL_I = DATA_DEPTH;
  localparam [PASS_CNT_W-1:0] PASS_FULL = PASS_FULL_I[PASS_CNT_W-1:0];
  localparam [DATA_CNT_W-1:0] DATA_FULL = DATA_FULL_I[DATA_CNT_W-1:0];
  localparam [PASS_PTR_W-1:0] PASS_LAST = PASS_LAST_I[PASS_PTR_W-1:0];
  localparam [DATA_PTR_W-1:0] DATA_LAST = DATA_LAST_I[DATA_PTR_W-1:0];
  localparam integer PAY_LAST_I = PAY_DEPTH - 1;
  localparam integer PAY_FULL_I = PAY_DEPTH;
  localparam [PAY_PTR_W-1:0] PAY_LAST = PAY_LAST_I[PAY_PTR_W-1:0];
  localparam [PAY_CNT_W-1:0] PAY_FULL = PAY_FULL_I[PAY_CNT_W-1:0];

  // Event sources, served round-robin
  localparam [1:0] SRC_PASS = 2'd0;
  localparam [1:0] SRC_DATA = 2'd1;
  localparam [1:0] SRC_PAY = 2'd2;

  input wire clk;
  input wire rst_n;

  input wire tp_err_valid_t4;
  input wire [SET_W-1:0] tp_err_set_t4;
  input wire [NUM_WAYS-1:0] tp_err_tag_sbe_t4;
  input wire [NUM_WAYS-1:0] tp_err_tag_dbe_t4;
  input wire [NUM_WAYS-1:0] tp_err_dir_sbe_t4;
  input wire [NUM_WAYS-1:0] tp_err_dir_dbe_t4;
  input wire [TAG_SYN_ROW_W-1:0] tp_err_tag_syn_t4;
  input wire [DIR_SYN_ROW_W-1:0] tp_err_dir_syn_t4;
  input wire ev_err_valid;
  input wire [ERR_CLASS_W-1:0] ev_err_class;
  input wire [SYN_W-1:0] ev_err_syndrome;

  input wire dat_err_valid;
  input wire [SET_W-1:0] dat_err_set;
  input wire [WAY_W-1:0] dat_err_way;
  input wire [LINE_WORDS-1:0] dat_err_sbe;
  input wire [LINE_WORDS-1:0] dat_err_dbe;
  input wire [DATA_SYN_ROW_W-1:0] dat_err_syndrome;
  input wire dat_err_recovered;

  input wire tp_pay_err_valid_t5;
  input wire [SET_W-1:0] tp_pay_err_set_t5;
  input wire [LINE_WORDS-1:0] tp_pay_err_sbe_t5;
  input wire [LINE_WORDS-1:0] tp_pay_err_dbe_t5;
  input wire [PAY_SYN_ROW_W-1:0] tp_pay_err_syn_t5;

  input wire [PIPE_CNT_W-1:0] pipe_count;
  input wire [READS_W-1:0] dat_reads_pending;
  output wire err_pass_room;

  output reg bk_err_valid;
  input wire bk_err_ready;
  output reg [ERR_CLASS_W-1:0] bk_err_class;
  output reg [ERR_ARRAY_W-1:0] bk_err_array;
  output reg [SET_W-1:0] bk_err_set;
  output reg [WAY_W-1:0] bk_err_way;
  output reg [2:0] bk_err_word;
  output reg [SYN_W-1:0] bk_err_syndrome;

  // Pass records: the set, the entries in error and their syndromes, and the PLRU word
  reg [SET_W-1:0] pass_set_q[0:PASS_DEPTH-1];
  reg [NUM_WAYS-1:0] pass_tag_q[0:PASS_DEPTH-1];
  reg [NUM_WAYS-1:0] pass_tag_dbe_q[0:PASS_DEPTH-1];
  reg [NUM_WAYS-1:0] pass_dir_q[0:PASS_DEPTH-1];
  reg [NUM_WAYS-1:0] pass_dir_dbe_q[0:PASS_DEPTH-1];
  reg [TAG_SYN_ROW_W-1:0] pass_tag_syn_q[0:PASS_DEPTH-1];
  reg [DIR_SYN_ROW_W-1:0] pass_dir_syn_q[0:PASS_DEPTH-1];
  reg [PASS_DEPTH-1:0] pass_plru_q;
  reg [ERR_CLASS_W-1:0] pass_plru_class_q[0:PASS_DEPTH-1];
  reg [SYN_W-1:0] pass_plru_syn_q[0:PASS_DEPTH-1];
  reg [PASS_PTR_W-1:0] pass_head_q;
  reg [PASS_PTR_W-1:0] pass_tail_q;
  reg [PASS_CNT_W-1:0] pass_count_q;

  // Data records: one read's words in error
  reg [SET_W-1:0] data_set_q[0:DATA_DEPTH-1];
  reg [WAY_W-1:0] data_way_q[0:DATA_DEPTH-1];
  reg [LINE_WORDS-1:0] data_sbe_q[0:DATA_DEPTH-1];
  reg [LINE_WORDS-1:0] data_dbe_q[0:DATA_DEPTH-1];
  reg [DATA_SYN_ROW_W-1:0] data_syn_q[0:DATA_DEPTH-1];
  reg [DATA_DEPTH-1:0] data_recovered_q;
  reg [DATA_PTR_W-1:0] data_head_q;
  reg [DATA_PTR_W-1:0] data_tail_q;
  reg [DATA_CNT_W-1:0] data_count_q;

  // Payload records: the words in error of one request's payload
  reg [SET_W-1:0] pay_set_q[0:PAY_DEPTH-1];
  reg [LINE_WORDS-1:0] pay_sbe_q[0:PAY_DEPTH-1];
  reg [LINE_WORDS-1:0] pay_dbe_q[0:PAY_DEPTH-1];
  reg [PAY_SYN_ROW_W-1:0] pay_syn_q[0:PAY_DEPTH-1];
  reg [PAY_PTR_W-1:0] pay_head_q;
  reg [PAY_PTR_W-1:0] pay_tail_q;
  reg [PAY_CNT_W-1:0] pay_count_q;

  reg [1:0] last_source_q;

  wire pass_push = tp_err_valid_t4 || ev_err_valid;
  wire data_push = dat_err_valid && ((dat_err_sbe | dat_err_dbe) != {LINE_WORDS{1'b0}});
  wire pay_push = tp_pay_err_valid_t5;

  // Hold new passes unless every pass in flight and every read can still leave a record. The one
  // added place is for a read that has left the pending count and sends its record next cycle.
  // A payload record arrives at T5, so the place of the pass at T5 is counted by its push.
  assign err_pass_room =
      ({{(32 - PASS_CNT_W) {1'b0}}, PASS_FULL - pass_count_q} >
       {{(32 - PIPE_CNT_W) {1'b0}}, pipe_count}) &&
      ({{(32 - DATA_CNT_W) {1'b0}}, DATA_FULL - data_count_q} >
       {{(32 - READS_W) {1'b0}}, dat_reads_pending} + {{(32 - PIPE_CNT_W) {1'b0}}, pipe_count} + 1) &&
      ({{(32 - PAY_CNT_W) {1'b0}}, PAY_FULL - pay_count_q} >
       {{(32 - PIPE_CNT_W) {1'b0}}, pipe_count} + {31'd0, pay_push});

  // Read the head records
  reg [SET_W-1:0] pass_set;
  reg [NUM_WAYS-1:0] pass_tag;
  reg [NUM_WAYS-1:0] pass_tag_dbe;
  reg [NUM_WAYS-1:0] pass_dir;
  reg [NUM_WAYS-1:0] pass_dir_dbe;
  reg [TAG_SYN_ROW_W-1:0] pass_tag_syn;
  reg [DIR_SYN_ROW_W-1:0] pass_dir_syn;
  reg pass_plru;
  reg [ERR_CLASS_W-1:0] pass_plru_class;
  reg [SYN_W-1:0] pass_plru_syn;
  reg [SET_W-1:0] data_set;
  reg [WAY_W-1:0] data_way;
  reg [LINE_WORDS-1:0] data_sbe;
  reg [LINE_WORDS-1:0] data_dbe;
  reg [DATA_SYN_ROW_W-1:0] data_syn;
  reg data_recovered;
  reg [SET_W-1:0] pay_set;
  reg [LINE_WORDS-1:0] pay_sbe;
  reg [LINE_WORDS-1:0] pay_dbe;
  reg [PAY_SYN_ROW_W-1:0] pay_syn;
  integer entry;

  always @(*) begin
    pass_set = {SET_W{1'b0}};
    pass_tag = {NUM_WAYS{1'b0}};
    pass_tag_dbe = {NUM_WAYS{1'b0}};
    pass_dir = {NUM_WAYS{1'b0}};
    pass_dir_dbe = {NUM_WAYS{1'b0}};
    pass_tag_syn = {TAG_SYN_ROW_W{1'b0}};
    pass_dir_syn = {DIR_SYN_ROW_W{1'b0}};
    pass_plru = 1'b0;
    pass_plru_class = ERR_CORRECTABLE;
    pass_plru_syn = {SYN_W{1'b0}};
    for (entry = 0; entry < PASS_DEPTH; entry = entry + 1) begin
      if (pass_head_q == entry[PASS_PTR_W-1:0]) begin
        pass_set = pass_set_q[entry];
        pass_tag = pass_tag_q[entry];
        pass_tag_dbe = pass_tag_dbe_q[entry];
        pass_dir = pass_dir_q[entry];
        pass_dir_dbe = pass_dir_dbe_q[entry];
        pass_tag_syn = pass_tag_syn_q[entry];
        pass_dir_syn = pass_dir_syn_q[entry];
        pass_plru = pass_plru_q[entry];
        pass_plru_class = pass_plru_class_q[entry];
        pass_plru_syn = pass_plru_syn_q[entry];
      end
    end
    data_set = {SET_W{1'b0}};
    data_way = {WAY_W{1'b0}};
    data_sbe = {LINE_WORDS{1'b0}};
    data_dbe = {LINE_WORDS{1'b0}};
    data_syn = {DATA_SYN_ROW_W{1'b0}};
    data_recovered = 1'b0;
    for (entry = 0; entry < DATA_DEPTH; entry = entry + 1) begin
      if (data_head_q == entry[DATA_PTR_W-1:0]) begin
        data_set = data_set_q[entry];
        data_way = data_way_q[entry];
        data_sbe = data_sbe_q[entry];
        data_dbe = data_dbe_q[entry];
        data_syn = data_syn_q[entry];
        data_recovered = data_recovered_q[entry];
      end
    end
    pay_set = {SET_W{1'b0}};
    pay_sbe = {LINE_WORDS{1'b0}};
    pay_dbe = {LINE_WORDS{1'b0}};
    pay_syn = {PAY_SYN_ROW_W{1'b0}};
    for (entry = 0; entry < PAY_DEPTH; entry = entry + 1) begin
      if (pay_head_q == entry[PAY_PTR_W-1:0]) begin
        pay_set = pay_set_q[entry];
        pay_sbe = pay_sbe_q[entry];
        pay_dbe = pay_dbe_q[entry];
        pay_syn = pay_syn_q[entry];
      end
    end
  end

  // Find the next event of the head pass record, lowest way first and the PLRU word last
  reg pass_event;
  reg [WAY_W-1:0] pass_way;
  reg pass_is_tag;
  reg pass_is_dir;
  reg pass_left;
  reg [ERR_CLASS_W-1:0] pass_class;
  reg [ERR_ARRAY_W-1:0] pass_array;
  reg [SYN_W-1:0] pass_syn;
  reg [NUM_WAYS-1:0] pass_tag_next;
  reg [NUM_WAYS-1:0] pass_dir_next;
  reg [TAG_ECC_W-1:0] way_tag_syn;
  reg [DIR_ECC_W-1:0] way_dir_syn;
  reg way_tag_dbe;
  reg way_dir_dbe;
  integer way;

  always @(*) begin
    pass_way   = {WAY_W{1'b0}};
    pass_event = 1'b0;
    for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
      if (pass_tag[way] || pass_dir[way]) begin
        pass_event = 1'b1;
        pass_way   = way[WAY_W-1:0];
      end
    end
    way_tag_syn = {TAG_ECC_W{1'b0}};
    way_dir_syn = {DIR_ECC_W{1'b0}};
    pass_is_tag = 1'b0;
    pass_is_dir = 1'b0;
    way_tag_dbe = 1'b0;
    way_dir_dbe = 1'b0;
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      if (pass_way == way[WAY_W-1:0]) begin
        way_tag_dbe = pass_tag_dbe[way];
        way_dir_dbe = pass_dir_dbe[way];
        way_tag_syn = pass_tag_syn[way*TAG_ECC_W+:TAG_ECC_W];
        way_dir_syn = pass_dir_syn[way*DIR_ECC_W+:DIR_ECC_W];
        pass_is_tag = pass_tag[way];
        pass_is_dir = pass_dir[way];
        if (pass_tag[way] && pass_dir[way] && !(pass_tag_dbe[way] && pass_dir_dbe[way])) begin
          pass_is_dir = 1'b0;
        end
      end
    end

    // A tag and directory DBE in one way is one uncontained event
    pass_class = ERR_CORRECTABLE;
    pass_array = ARR_TAG;
    pass_syn   = {{(SYN_W - TAG_ECC_W) {1'b0}}, way_tag_syn};
    if (pass_is_tag && pass_is_dir) begin
      pass_class = ERR_UE_UNCONTAINED;
      pass_array = ARR_TAG_AND_DIR;
    end else if (pass_is_tag) begin
      if (way_tag_dbe) pass_class = ERR_UE_RECOVERED;
    end else if (pass_is_dir) begin
      pass_array = ARR_DIR;
      pass_syn   = {{(SYN_W - DIR_ECC_W) {1'b0}}, way_dir_syn};
      if (way_dir_dbe) pass_class = ERR_UE_RECOVERED;
    end else begin
      pass_class = pass_plru_class;
      pass_array = ARR_PLRU;
      pass_syn   = pass_plru_syn;
    end

    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      pass_tag_next[way] = pass_tag[way] && !(pass_is_tag && pass_way == way[WAY_W-1:0]);
      pass_dir_next[way] = pass_dir[way] && !(pass_is_dir && pass_way == way[WAY_W-1:0]);
    end
    pass_left = (pass_tag_next != {NUM_WAYS{1'b0}}) || (pass_dir_next != {NUM_WAYS{1'b0}}) ||
        (pass_plru && pass_event);
  end

  // Return the first word in error of a record, its syndrome and the record without it
  function automatic [2*LINE_WORDS+3+SYN_W-1:0] next_word;
    input [LINE_WORDS-1:0] sbe;
    input [LINE_WORDS-1:0] dbe;
    input [LINE_WORDS*SYN_W-1:0] syndromes;
    input integer ecc_width;
    integer word;
    integer bit_index;
    reg [2:0] first;
    reg [LINE_WORDS-1:0] sbe_left;
    reg [LINE_WORDS-1:0] dbe_left;
    reg [SYN_W-1:0] syndrome;
    begin
      first = 3'd0;
      for (word = LINE_WORDS - 1; word >= 0; word = word - 1) begin
        if (sbe[word] || dbe[word]) first = word[2:0];
      end
      sbe_left = sbe;
      dbe_left = dbe;
      sbe_left[first] = 1'b0;
      dbe_left[first] = 1'b0;
      syndrome = {SYN_W{1'b0}};
      for (word = 0; word < LINE_WORDS; word = word + 1) begin
        if (first == word[2:0]) begin
          for (bit_index = 0; bit_index < ecc_width; bit_index = bit_index + 1) begin
            syndrome[bit_index] = syndromes[word*ecc_width+bit_index];
          end
        end
      end
      next_word = {sbe_left, dbe_left, first, syndrome};
    end
  endfunction

  // Find the next word in error of the head data and payload records
  reg [2:0] data_word;
  reg [LINE_WORDS-1:0] data_sbe_next;
  reg [LINE_WORDS-1:0] data_dbe_next;
  reg [ERR_CLASS_W-1:0] data_class;
  reg [SYN_W-1:0] data_word_syn;
  reg [2:0] pay_word;
  reg [LINE_WORDS-1:0] pay_sbe_next;
  reg [LINE_WORDS-1:0] pay_dbe_next;
  reg [SYN_W-1:0] pay_word_syn;

  always @(*) begin
    {data_sbe_next, data_dbe_next, data_word, data_word_syn} =
        next_word(data_sbe, data_dbe, data_syn, DATA_WORD_ECC_W);
    data_class = !data_dbe[data_word] ? ERR_CORRECTABLE :
        data_recovered ? ERR_UE_RECOVERED : ERR_UE_POISONED;
    {pay_sbe_next, pay_dbe_next, pay_word, pay_word_syn} =
        next_word(pay_sbe, pay_dbe, pay_syn, PAYLOAD_WORD_ECC_W);
  end

  // Return the first source after the last one served that has an event
  // The ready vector has a spare top bit, tied low, so that every value of the two-bit candidate
  // indexes inside it.
  function automatic [1:0] next_source;
    input [3:0] ready;
    input [1:0] last;
    integer step;
    reg [1:0] candidate;
    reg found;
    begin
      next_source = last;
      candidate = last;
      found = 1'b0;
      for (step = 0; step < 3; step = step + 1) begin
        candidate = (candidate == SRC_PAY) ? SRC_PASS : candidate + 1'b1;
        if (!found && ready[candidate]) begin
          next_source = candidate;
          found = 1'b1;
        end
      end
    end
  endfunction

  // Take one event per cycle, taking turns between the three queues
  wire out_free = !bk_err_valid || bk_err_ready;
  wire pass_ready = (pass_count_q != {PASS_CNT_W{1'b0}});
  wire data_ready = (data_count_q != {DATA_CNT_W{1'b0}});
  wire pay_ready = (pay_count_q != {PAY_CNT_W{1'b0}});
  wire [1:0] source = next_source({1'b0, pay_ready, data_ready, pass_ready}, last_source_q);
  wire take_pass = pass_ready && (source == SRC_PASS);
  wire take_data = data_ready && (source == SRC_DATA);
  wire take_pay = pay_ready && (source == SRC_PAY);
  wire pass_step = out_free && take_pass;
  wire data_step = out_free && take_data;
  wire pay_step = out_free && take_pay;
  wire pass_pop = pass_step && !pass_left;
  wire data_pop = data_step && ((data_sbe_next | data_dbe_next) == {LINE_WORDS{1'b0}});
  wire pay_pop = pay_step && ((pay_sbe_next | pay_dbe_next) == {LINE_WORDS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_err_valid <= 1'b0;
      last_source_q <= SRC_PAY;
      pass_head_q <= {PASS_PTR_W{1'b0}};
      pass_tail_q <= {PASS_PTR_W{1'b0}};
      pass_count_q <= {PASS_CNT_W{1'b0}};
      data_head_q <= {DATA_PTR_W{1'b0}};
      data_tail_q <= {DATA_PTR_W{1'b0}};
      data_count_q <= {DATA_CNT_W{1'b0}};
      pay_head_q <= {PAY_PTR_W{1'b0}};
      pay_tail_q <= {PAY_PTR_W{1'b0}};
      pay_count_q <= {PAY_CNT_W{1'b0}};
    end else begin
      if (out_free) bk_err_valid <= pass_ready || data_ready || pay_ready;
      if (pass_step || data_step || pay_step) last_source_q <= source;

      // Advance the pass queue
      if (pass_push)
        pass_tail_q <= (pass_tail_q == PASS_LAST) ? {PASS_PTR_W{1'b0}} : pass_tail_q + 1'b1;
      if (pass_pop)
        pass_head_q <= (pass_head_q == PASS_LAST) ? {PASS_PTR_W{1'b0}} : pass_head_q + 1'b1;
      pass_count_q <= pass_count_q + {{(PASS_CNT_W - 1) {1'b0}}, pass_push} -
          {{(PASS_CNT_W - 1) {1'b0}}, pass_pop};

      // Advance the data queue
      if (data_push)
        data_tail_q <= (data_tail_q == DATA_LAST) ? {DATA_PTR_W{1'b0}} : data_tail_q + 1'b1;
      if (data_pop)
        data_head_q <= (data_head_q == DATA_LAST) ? {DATA_PTR_W{1'b0}} : data_head_q + 1'b1;
      data_count_q <= data_count_q + {{(DATA_CNT_W - 1) {1'b0}}, data_push} -
          {{(DATA_CNT_W - 1) {1'b0}}, data_pop};

      // Advance the payload queue
      if (pay_push) pay_tail_q <= (pay_tail_q == PAY_LAST) ? {PAY_PTR_W{1'b0}} : pay_tail_q + 1'b1;
      if (pay_pop) pay_head_q <= (pay_head_q == PAY_LAST) ? {PAY_PTR_W{1'b0}} : pay_head_q + 1'b1;
      pay_count_q <= pay_count_q + {{(PAY_CNT_W - 1) {1'b0}}, pay_push} -
          {{(PAY_CNT_W - 1) {1'b0}}, pay_pop};
    end
  end

  // Write records at the tail and clear reported errors at the head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_plru_q <= {PASS_DEPTH{1'b0}};
      data_recovered_q <= {DATA_DEPTH{1'b0}};
      for (entry = 0; entry < PASS_DEPTH; entry = entry + 1) begin
        pass_tag_q[entry] <= {NUM_WAYS{1'b0}};
        pass_dir_q[entry] <= {NUM_WAYS{1'b0}};
      end
      for (entry = 0; entry < DATA_DEPTH; entry = entry + 1) begin
        data_sbe_q[entry] <= {LINE_WORDS{1'b0}};
        data_dbe_q[entry] <= {LINE_WORDS{1'b0}};
      end
      for (entry = 0; entry < PAY_DEPTH; entry = entry + 1) begin
        pay_sbe_q[entry] <= {LINE_WORDS{1'b0}};
        pay_dbe_q[entry] <= {LINE_WORDS{1'b0}};
      end
    end else begin
      for (entry = 0; entry < PASS_DEPTH; entry = entry + 1) begin
        if (pass_step && pass_head_q == entry[PASS_PTR_W-1:0]) begin
          pass_tag_q[entry] <= pass_tag_next;
          pass_dir_q[entry] <= pass_dir_next;
          if (!pass_event) pass_plru_q[entry] <= 1'b0;
        end
        if (pass_push && pass_tail_q == entry[PASS_PTR_W-1:0]) begin
          pass_tag_q[entry] <= tp_err_valid_t4 ? (tp_err_tag_sbe_t4 | tp_err_tag_dbe_t4) :
              {NUM_WAYS{1'b0}};
          pass_dir_q[entry] <= tp_err_valid_t4 ? (tp_err_dir_sbe_t4 | tp_err_dir_dbe_t4) :
              {NUM_WAYS{1'b0}};
          pass_plru_q[entry] <= ev_err_valid;
        end
      end
      for (entry = 0; entry < DATA_DEPTH; entry = entry + 1) begin
        if (data_step && data_head_q == entry[DATA_PTR_W-1:0]) begin
          data_sbe_q[entry] <= data_sbe_next;
          data_dbe_q[entry] <= data_dbe_next;
        end
        if (data_push && data_tail_q == entry[DATA_PTR_W-1:0]) begin
          data_sbe_q[entry] <= dat_err_sbe;
          data_dbe_q[entry] <= dat_err_dbe;
          data_recovered_q[entry] <= dat_err_recovered;
        end
      end
      for (entry = 0; entry < PAY_DEPTH; entry = entry + 1) begin
        if (pay_step && pay_head_q == entry[PAY_PTR_W-1:0]) begin
          pay_sbe_q[entry] <= pay_sbe_next;
          pay_dbe_q[entry] <= pay_dbe_next;
        end
        if (pay_push && pay_tail_q == entry[PAY_PTR_W-1:0]) begin
          pay_sbe_q[entry] <= tp_pay_err_sbe_t5;
          pay_dbe_q[entry] <= tp_pay_err_dbe_t5;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < PASS_DEPTH; entry = entry + 1) begin
      if (pass_push && pass_tail_q == entry[PASS_PTR_W-1:0]) begin
        pass_set_q[entry] <= tp_err_set_t4;
        pass_tag_dbe_q[entry] <= tp_err_tag_dbe_t4;
        pass_dir_dbe_q[entry] <= tp_err_dir_dbe_t4;
        pass_tag_syn_q[entry] <= tp_err_tag_syn_t4;
        pass_dir_syn_q[entry] <= tp_err_dir_syn_t4;
        pass_plru_class_q[entry] <= ev_err_class;
        pass_plru_syn_q[entry] <= ev_err_syndrome;
      end
    end
    for (entry = 0; entry < DATA_DEPTH; entry = entry + 1) begin
      if (data_push && data_tail_q == entry[DATA_PTR_W-1:0]) begin
        data_set_q[entry] <= dat_err_set;
        data_way_q[entry] <= dat_err_way;
        data_syn_q[entry] <= dat_err_syndrome;
      end
    end
    for (entry = 0; entry < PAY_DEPTH; entry = entry + 1) begin
      if (pay_push && pay_tail_q == entry[PAY_PTR_W-1:0]) begin
        pay_set_q[entry] <= tp_pay_err_set_t5;
        pay_syn_q[entry] <= tp_pay_err_syn_t5;
      end
    end
  end

  // Register the event
  always @(posedge clk) begin
    if (out_free && take_pass) begin
      bk_err_class <= pass_class;
      bk_err_array <= pass_array;
      bk_err_set <= pass_set;
      bk_err_way <= (pass_event) ? pass_way : {WAY_W{1'b0}};
      bk_err_word <= 3'd0;
      bk_err_syndrome <= pass_syn;
    end else if (out_free && take_data) begin
      bk_err_class <= data_class;
      bk_err_array <= ARR_DATA;
      bk_err_set <= data_set;
      bk_err_way <= data_way;
      bk_err_word <= data_word;
      bk_err_syndrome <= data_word_syn;
    end else if (out_free && take_pay) begin
      bk_err_class <= pay_dbe[pay_word] ? ERR_UE_POISONED : ERR_CORRECTABLE;
      bk_err_array <= ARR_PAYLOAD;
      bk_err_set <= pay_set;
      bk_err_way <= {WAY_W{1'b0}};
      bk_err_word <= pay_word;
      bk_err_syndrome <= pay_word_syn;
    end
  end

endmodule
