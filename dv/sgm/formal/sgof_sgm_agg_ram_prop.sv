// =============================================================================
// sgof_sgm_agg_ram_prop.sv : formal check of one path RAM or skew buffer
// =============================================================================

// One reader slot is watched per job, picked freely at the start, so the check
// holds for every reader. The harness gives each slot its pixel number in the
// sequence of its row kind and counts the slots it has sent. Slot numbers are
// pixel number times G plus the group.
module sgof_sgm_agg_ram_prop
  import sgof_pkg::DimW;
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter int          Offset     = 0,
    parameter bit          LINE       = 1'b1,  // path RAM, else skew buffer
    parameter int unsigned WIDTH      = 32,
    parameter int unsigned GROUPS     = 2,
    parameter int unsigned MAX_GROUPS = 2,
    parameter int unsigned AddrW      = 6,
    parameter int unsigned StageDepth = 3,
    parameter int unsigned NumW       = 8,
    parameter int unsigned SlotNumW   = 10,
    parameter int unsigned CountW     = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear,
    input logic flush,

    input logic                 in_valid,
    input sgm_slot_t            in_slot,
    input logic      [NumW-1:0] in_pixel,

    input logic [  NumW-1:0] watch_pixel,
    input logic [GroupW-1:0] watch_group,

    input logic [SlotNumW-1:0] writer_slots,
    input logic [SlotNumW-1:0] reader_slots,
    input logic [SlotNumW-1:0] head_time,

    input logic              push,
    input logic              request_en,
    input logic              request_we,
    input logic [ AddrW-1:0] request_addr,
    input logic [CountW-1:0] stage_count,
    input logic [ AddrW-1:0] stage_addr  [StageDepth]  // staged addresses from the head on
);

  // The port registers the RAM access a clock after the request, so a staged
  // word leaves the staging FIFO a clock before its RAM write, and a read
  // reaches the RAM with its slot at StageIn. A write requested in the clock
  // of a clear still lands after it.
  logic             cleared_q;
  logic             ram_en;
  logic             ram_we;
  logic [AddrW-1:0] ram_addr;

  always_ff @(posedge clk_i) begin
    cleared_q <= !rst_ni || clear;
    if (!rst_ni) begin
      ram_en <= 1'b0;
      ram_we <= 1'b0;
    end else begin
      ram_en <= request_en;
      ram_we <= request_we;
    end
    ram_addr <= request_addr;
  end

  localparam logic WriterB = LINE;
  localparam logic ReaderB = !LINE;
  localparam int unsigned QueueW = $clog2(StageDepth + 2);

  // Reads come in runs of at most G clocks, so every word ahead of a staged
  // word and the word itself are written within G + 1 clocks each.
  localparam int unsigned MaxAge = StageDepth * (GROUPS + 1);
  localparam int unsigned AgeW = $clog2(MaxAge + 2);

  typedef struct packed {
    logic [NumW-1:0]   pixel;
    logic [GroupW-1:0] group;
  } tag_t;

  function automatic logic [AddrW-1:0] layout(input tag_t tag);
    if (LINE) begin
      return AddrW'((32'(tag.pixel) % WIDTH) * MAX_GROUPS + 32'(tag.group));
    end
    return AddrW'(32'(PixelW'(tag.pixel)) * MAX_GROUPS + 32'(tag.group));
  endfunction

  // Clock of a slot in its job when the head leaves no idle clock
  function automatic logic [SlotNumW-1:0] slot_time(input logic row_b, input logic [NumW-1:0] pixel,
                                                    input logic [GroupW-1:0] group);
    if (row_b) begin
      return SlotNumW'((32'(pixel) + Skew) * 2 * GROUPS + GROUPS + 32'(group));
    end
    return SlotNumW'(32'(pixel) * 2 * GROUPS + 32'(group));
  endfunction

  function automatic logic [SlotNumW-1:0] slot_number(input logic [NumW-1:0] pixel, input int group);
    return SlotNumW'(32'(pixel) * GROUPS + group);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot pipeline shadow
  // ---------------------------------------------------------------------------
  logic      [Stages:1] valid_q;
  sgm_slot_t [Stages:1] slot_q;
  tag_t      [Stages:1] tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid};
    end
    slot_q <= {slot_q[Stages-1:1], in_slot};
    tag_q  <= {tag_q[Stages-1:1], tag_t'{pixel: in_pixel, group: in_slot.group}};
  end

  // ---------------------------------------------------------------------------
  // Reads and pushes that are due
  // ---------------------------------------------------------------------------
  logic q_inside;
  logic read_due;
  logic word_due;
  logic first_due;
  logic ram_read;
  logic ram_write;
  tag_t push_tag;

  always_comb begin
    q_inside = 1'b1;
    if (Offset < 0) begin
      q_inside = slot_q[StageIn].x != '0;
    end else if (Offset > 0) begin
      q_inside = !slot_q[StageIn].last_col;
    end
  end

  assign read_due = valid_q[StageIn] && (slot_q[StageIn].row_b == ReaderB) && q_inside
                 && !(LINE && slot_q[StageIn].top_row);
  assign word_due = valid_q[StageWord] && (slot_q[StageWord].row_b == WriterB) && !slot_q[StageWord].first;
  assign first_due = valid_q[Stages] && (slot_q[Stages].row_b == WriterB) && slot_q[Stages].last;
  assign ram_read = ram_en && !ram_we;
  assign ram_write = ram_en && ram_we && !cleared_q;
  assign push_tag = first_due ? tag_t'{pixel: tag_q[Stages].pixel, group: '0} : tag_q[StageWord];

  // ---------------------------------------------------------------------------
  // Staged words
  // ---------------------------------------------------------------------------
  tag_t              queue_q   [StageDepth];
  logic [  AgeW-1:0] age_q     [StageDepth];
  logic [QueueW-1:0] queued_q;
  tag_t              write_tag;
  logic              pop;

  assign write_tag = queue_q[0];
  assign pop       = ram_write && (queued_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + QueueW'(push) - QueueW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < StageDepth; entry++) begin
      if (ram_write && (entry + 1 < StageDepth)) begin
        queue_q[entry] <= queue_q[entry+1];
        age_q[entry]   <= (age_q[entry+1] == '1) ? '1 : age_q[entry+1] + 1'b1;
      end else if (!ram_write) begin
        age_q[entry] <= (age_q[entry] == '1) ? '1 : age_q[entry] + 1'b1;
      end
    end
    if (push) begin
      queue_q[queued_q-QueueW'(pop)] <= push_tag;
      age_q[queued_q-QueueW'(pop)]   <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Watched reader and its writer
  // ---------------------------------------------------------------------------
  tag_t             reader;
  tag_t             writer;
  logic             watched_read;
  logic [AddrW-1:0] landed_addr_q;
  logic             landed_q;
  logic             clobbered_q;

  assign reader = '{pixel: watch_pixel, group: watch_group};
  assign writer = '{pixel: NumW'(32'(watch_pixel) + Offset - (LINE ? WIDTH : 0)), group: watch_group};
  assign watched_read = valid_q[StageIn] && (slot_q[StageIn].row_b == ReaderB) && (tag_q[StageIn] == reader);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      landed_q    <= 1'b0;
      clobbered_q <= 1'b0;
    end else if (ram_write && (write_tag == writer)) begin
      landed_q      <= 1'b1;
      landed_addr_q <= ram_addr;
      clobbered_q   <= 1'b0;
    end else if (ram_en && ram_we && landed_q && (ram_addr == landed_addr_q)) begin
      clobbered_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Progress of the watched slots
  // ---------------------------------------------------------------------------
  // The word of group 0 is staged with the pixel minimum, when the last group
  // of the pixel reaches the last stage.
  function automatic logic staged_before(input tag_t tag);
    logic                     first;
    int unsigned              stage;
    logic        [GroupW-1:0] group;
    logic                     in_flight;
    first     = (tag.group == '0);
    stage     = first ? Stages : StageWord;
    group     = first ? GroupW'(GROUPS - 1) : tag.group;
    in_flight = 1'b0;
    for (int index = 1; index <= Stages; index++) begin
      if ((index <= stage) && valid_q[index] && (slot_q[index].row_b == WriterB)
          && (tag_q[index].pixel == tag.pixel) && (tag_q[index].group == group)) begin
        in_flight = 1'b1;
      end
    end
    return (slot_number(tag.pixel, int'(group)) < writer_slots) && !in_flight;
  endfunction

  // Words of a pixel leave the staging in group order, group 0 last
  function automatic logic [SlotNumW:0] stage_order(input tag_t tag);
    logic first;
    first = (tag.group == '0);
    return {slot_number(tag.pixel, first ? int'(GROUPS - 1) : int'(tag.group)), first};
  endfunction

  logic writer_queued;
  logic entry_staged  [StageDepth];
  logic reader_done;

  always_comb begin
    writer_queued = 1'b0;
    for (int entry = 0; entry < StageDepth; entry++) begin
      if ((QueueW'(entry) < queued_q) && (queue_q[entry] == writer)) begin
        writer_queued = 1'b1;
      end
      entry_staged[entry] = staged_before(queue_q[entry]);
    end
  end

  assign reader_done = (slot_number(reader.pixel, int'(reader.group)) < reader_slots) && !watched_read;

  // Slot number each stage must hold, counted back from the slots sent
  logic [SlotNumW-1:0] stage_number[Stages:1];

  always_comb begin
    logic [SlotNumW-1:0] writer_back;
    logic [SlotNumW-1:0] reader_back;
    writer_back = writer_slots;
    reader_back = reader_slots;
    for (int stage = 1; stage <= Stages; stage++) begin
      if (valid_q[stage] && (slot_q[stage].row_b == WriterB)) begin
        writer_back = writer_back - 1'b1;
      end
      if (valid_q[stage] && (slot_q[stage].row_b == ReaderB)) begin
        reader_back = reader_back - 1'b1;
      end
      stage_number[stage] = (slot_q[stage].row_b == WriterB) ? writer_back : reader_back;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Reads and staged words exactly when due
      assert (ram_read == read_due);
      assert (push == (word_due || first_due));
      assert (!(word_due && first_due));
      assert (!push || (32'(queued_q) < StageDepth));
      assert (!ram_write || (queued_q != '0));
      assert (!ram_write || (ram_addr == layout(write_tag)));

      // The watched read finds its writer's word, not yet overwritten
      assert (!watched_read || (landed_q && !clobbered_q && (ram_addr == landed_addr_q)));

      // Helpers
      for (int stage = 1; stage <= Stages; stage++) begin
        assert (!valid_q[stage] || (slot_number(
            tag_q[stage].pixel, int'(tag_q[stage].group)
        ) == stage_number[stage]));
        assert (!valid_q[stage] || (32'(head_time) <= 32'(slot_time(
            slot_q[stage].row_b, tag_q[stage].pixel, tag_q[stage].group
        )) + stage));
      end
      for (int entry = 0; entry < StageDepth; entry++) begin
        assert (!(QueueW'(entry) < queued_q) || (32'(head_time) <= 32'(slot_time(
            WriterB,
            queue_q[entry].pixel,
            (queue_q[entry].group == '0) ? GroupW'(GROUPS - 1) : queue_q[entry].group
        )) + ((queue_q[entry].group == '0) ? Stages : StageWord) + 1 + 32'(age_q[entry])));
      end
      assert (queued_q == QueueW'(stage_count) + QueueW'(ram_write));
      for (int entry = 0; entry + 1 < StageDepth; entry++) begin
        assert (!(QueueW'(entry) < QueueW'(stage_count)) || !ram_write ||
                (stage_addr[entry] == layout(queue_q[entry+1])));
      end
      for (int entry = 0; entry < StageDepth; entry++) begin
        assert (!(QueueW'(entry) < QueueW'(stage_count)) || ram_write || (stage_addr[entry] == layout(
            queue_q[entry]
        )));
        assert (!(QueueW'(entry) < queued_q) || (32'(queue_q[entry].group) < GROUPS));
        assert (!(QueueW'(entry) < queued_q) || entry_staged[entry]);
        assert (!(QueueW'(entry) < queued_q) || (32'(age_q[entry]) <= MaxAge));
        if (entry > 0) begin
          assert (!(QueueW'(entry) < queued_q) ||
                  (stage_order(queue_q[entry-1]) < stage_order(queue_q[entry])));
        end
      end
      assert (landed_q == (staged_before(writer) && !writer_queued));
      assert (!landed_q || (landed_addr_q == layout(writer)));
      assert (!clobbered_q || reader_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Reads reached
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (watched_read && ram_read);
      cover (ram_write && landed_q && (ram_addr == landed_addr_q) && (write_tag != writer));
    end
  end

endmodule
