// Info leaf map from the interleaving pattern

`include "cb_assert.svh"

module cb_plan_info
  import cb_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    localparam int unsigned Beats = MaxK / Lanes,
    localparam int unsigned BeatW = $clog2(Beats),
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned LaneCountW = $clog2(Lanes + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic             half_i,
    input  logic  [  KW-1:0] k_i,
    input  logic             active_i,
    output logic             done_o,
    output info_t [MaxK-1:0] info_o
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned PatternW = 8;
  localparam int unsigned BeatSlots = 1 << BeatW;

  // Every info bit of a code has K = A' + 24, so payload bit j = Pi(k) of the pattern
  // entry p satisfies A' - 1 - j = 139 - p. The CRC column and the CRC flag therefore
  // depend on the pattern entry alone, and only pos depends on K. A CRC bit carries the
  // one-hot of the accumulator bit it is checked against in place of a column, which keeps
  // A' off the path unit's CRC check. The table is laid
  // out by beat and lane in stream order, padded to a power of two.
  function automatic info_t [BeatSlots-1:0][Lanes-1:0] pattern_beats();
    info_t [BeatSlots-1:0][Lanes-1:0] beats;
    for (int unsigned beat = 0; beat < BeatSlots; beat++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        beats[beat][lane] = '0;
      end
    end
    for (int unsigned beat = 0; beat < Beats; beat++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        int unsigned pattern;
        pattern = int'(cb_rom_pkg::IIL_MAX[MaxK-1-beat*Lanes-lane]);
        beats[beat][lane].pos = PatternW'(pattern);
        beats[beat][lane].is_crc = pattern >= MaxA;
        if (pattern < MaxA) begin
          beats[beat][lane].col = cb_rom_pkg::CRC_COL[MaxA-1-pattern];
        end else begin
          beats[beat][lane].col = CrcW'(1) << (CrcW - 1 - (pattern - MaxA));
        end
      end
    end
    return beats;
  endfunction

  localparam info_t [BeatSlots-1:0][Lanes-1:0] PatternBeats = pattern_beats();

  logic busy_q;
  logic issue_q;
  logic [BeatW-1:0] beat_q;
  logic fetch_valid_q;
  logic fetch_half_q;
  logic [Lanes-1:0] fetch_keep_q;
  info_t [Lanes-1:0] fetch_entry_q;
  info_t [NumHalves-1:0][MaxK-1:0] map_q;
  logic done_q;

  logic last_beat;
  logic [PatternW-1:0] dropped;
  logic [Lanes-1:0] keep;
  info_t [Lanes-1:0] entry;
  info_t [Lanes-1:0] packed_entry;
  logic [LaneCountW-1:0] kept;

  // Stream the pattern from its last entry down
  assign last_beat = beat_q == BeatW'(Beats - 1);
  assign dropped   = PatternW'(MaxK) - PatternW'(k_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      issue_q <= 1'b0;
      beat_q  <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      issue_q <= 1'b1;
      beat_q  <= '0;
    end else begin
      if (issue_q) begin
        beat_q <= beat_q + BeatW'(1);
        if (last_beat) begin
          issue_q <= 1'b0;
        end
      end
      if (done_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Keep entries at least 164 - K and rebase them to Pi(k)
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    info_t pattern_entry;

    assign pattern_entry = PatternBeats[beat_q][lane];
    assign keep[lane] = pattern_entry.pos >= dropped;
    assign entry[lane] = '{
            is_crc: pattern_entry.is_crc,
            pos: pattern_entry.pos - dropped,
            col: pattern_entry.col
        };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_half_q  <= 1'b0;
      fetch_keep_q  <= '0;
      fetch_entry_q <= '0;
    end else begin
      fetch_valid_q <= issue_q && !start_i;
      fetch_half_q  <= half_i;
      fetch_keep_q  <= keep;
      fetch_entry_q <= entry;
    end
  end

  // Pack kept entries with the lowest pattern index first. Lane 0 holds the highest
  // index of its beat, so the packing counts from the last lane.
  always_comb begin
    packed_entry = '0;
    kept = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (fetch_keep_q[lane]) begin
        packed_entry[LaneW'(kept)] = fetch_entry_q[lane];
        kept = kept + LaneCountW'(1);
      end
    end
  end

  // Shift the beat in at entry 0, so that entry k ends up holding Pi(k)
  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    logic shift;

    assign shift = fetch_valid_q && fetch_half_q == 1'(half);

    for (genvar index = 0; index < MaxK; index++) begin : g_entry
      info_t [Lanes:0] shifted;
      info_t next_entry;

      assign shifted[0] = map_q[half][index];
      for (genvar count = 1; count <= Lanes; count++) begin : g_count
        if (index >= count) begin : g_old
          assign shifted[count] = map_q[half][index-count];
        end else begin : g_new
          assign shifted[count] = packed_entry[index];
        end
      end

      always_comb begin
        next_entry = shifted[0];
        for (int unsigned count = 1; count <= Lanes; count++) begin
          if (kept == LaneCountW'(count)) begin
            next_entry = shifted[count];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (shift) begin
          map_q[half][index] <= next_entry;
        end
      end
    end
  end

  // Finish once the last beat is in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && !done_q && !start_i && !issue_q && fetch_valid_q;
    end
  end

  assign done_o = done_q;
  assign info_o = map_q[active_i];

  `CB_ASSERT_INIT(LanesDividePattern, (MaxK % Lanes) == 0 && Lanes >= 1)
  `CB_ASSERT(KInRange, busy_q |-> k_i > KW'(CrcW) && k_i <= KW'(MaxK))
  `CB_ASSERT(NoStartWhileBusy, start_i |-> !busy_q || done_q)
  `CB_ASSERT(HalfStable, fetch_valid_q && !start_i |-> half_i == fetch_half_q)
  `CB_ASSERT_KNOWN(DoneKnown, done_o)
  `CB_ASSERT(DonePulse, done_o |=> !done_o)

endmodule
