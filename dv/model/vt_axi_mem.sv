// AXI4 read-only memory model over a vt_image

module vt_axi_mem #(
    parameter int unsigned SEED = 1,
    parameter int unsigned LAT_MIN = 40,
    parameter int unsigned LAT_MAX = 120,
    parameter int unsigned MAX_OUTSTANDING = 6
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    input  logic [  2:0] m_axi_arid,
    input  logic [ 55:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic [  2:0] m_axi_arsize,
    input  logic [  1:0] m_axi_arburst,
    input  logic         m_axi_arlock,
    input  logic [  3:0] m_axi_arcache,
    input  logic [  2:0] m_axi_arprot,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,
    output logic [  2:0] m_axi_rid,
    output logic [127:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast
);

  import vt_model_pkg::*;

  typedef struct packed {
    vt_axi_read_t rec;
    longint unsigned due;
    bit sending;
    bit held;
    bit placed;
    bit [127:0] data;
  } inflight_t;

  vt_image image;

  // knobs
  int unsigned lat_min = LAT_MIN;
  int unsigned lat_max = LAT_MAX;
  int unsigned ar_stall_pct = 0;
  int unsigned r_gap_pct = 0;
  int unsigned error_per_mille = 0;
  bit [1:0] error_kind = RESP_SLVERR;
  bit quiet = 0;
  bit data_at_ar = 0;

  // statistics, kept across resets
  int unsigned reads;
  int unsigned errors_sent;
  int unsigned protocol_errors;
  int unsigned max_outstanding;
  vt_axi_read_t log[$];
  longint unsigned cycle;

  inflight_t inflight[$];
  vt_beat_t beat_at[bit [52:0]];
  bit [63:0] rng = 64'h9e37_79b9_7f4a_7c15 ^ 64'(SEED);
  logic ar_waiting;
  logic [2:0] ar_id_held;
  logic [55:0] ar_addr_held;

  function void set_image(vt_image img);
    image = img;
  endfunction

  function void configure(int unsigned lat_min_cycles, int unsigned lat_max_cycles,
                          int unsigned ar_stall_percent, int unsigned r_gap_percent);
    lat_min = lat_min_cycles;
    lat_max = (lat_max_cycles < lat_min_cycles) ? lat_min_cycles : lat_max_cycles;
    ar_stall_pct = ar_stall_percent;
    r_gap_pct = r_gap_percent;
  endfunction

  function void set_error_rate(int unsigned per_mille, bit [1:0] resp);
    error_per_mille = per_mille;
    error_kind = resp;
  endfunction

  // Off by default. When on, a read returns the image as it was at its AR
  // handshake, as real memory does for a read that got there before a store.
  function void set_data_at_ar(bit on);
    data_at_ar = on;
  endfunction

  // Reads of the 8-byte word at addr with the AR handshake before cycle
  // ar_by send their R beat in cycle beat, or in the cycle after the
  // handshake if that is later. With once set only the next such read is
  // placed. A read from ar_by on gets the configured latency and ends the
  // placement.
  function void place_beat(bit [55:0] addr, longint unsigned beat, longint unsigned ar_by = '1,
                           bit once = 0);
    beat_at[53'(addr >> 3)] = '{beat: beat, ar_by: ar_by, once: once};
  endfunction

  function void clear_beats();
    beat_at.delete();
  endfunction

  function void reseed(int unsigned seed);
    rng = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
  endfunction

  function void clear_log();
    log.delete();
  endfunction

  function int outstanding();
    return inflight.size();
  endfunction

  // xorshift64, so that the model draws no numbers from the testbench's own stream
  function int unsigned draw(int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (range == 0) ? 0 : rng[63:32] % range;
  endfunction

  function void protocol_error(string text);
    protocol_errors++;
    if (!quiet) $error("vt_axi_mem: cycle %0d: %s", cycle, text);
  endfunction

  function void check_ar();
    if (m_axi_arlen != 8'd0) protocol_error($sformatf("ARLEN %0d", m_axi_arlen));
    if (m_axi_arsize != 3'd3) protocol_error($sformatf("ARSIZE %0d", m_axi_arsize));
    if (m_axi_arburst != 2'b01) protocol_error($sformatf("ARBURST %b", m_axi_arburst));
    if (m_axi_arlock != 1'b0) protocol_error("ARLOCK set");
    if (m_axi_arcache != 4'b0011) protocol_error($sformatf("ARCACHE %b", m_axi_arcache));
    if (m_axi_arprot != 3'b001) protocol_error($sformatf("ARPROT %b", m_axi_arprot));
    if (m_axi_araddr[2:0] != 3'd0)
      protocol_error($sformatf("ARADDR %h not 8-byte aligned", m_axi_araddr));
    if (m_axi_arid >= 3'(MAX_OUTSTANDING)) protocol_error($sformatf("ARID %0d", m_axi_arid));
    if (inflight.size() >= MAX_OUTSTANDING)
      protocol_error($sformatf("more than %0d reads outstanding", MAX_OUTSTANDING));
    foreach (inflight[k])
    if (inflight[k].rec.id == m_axi_arid)
      protocol_error($sformatf("second read on ARID %0d", m_axi_arid));
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // The queue and counters are model state updated in place, not flops.
  // verilator lint_off BLKSEQ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight.delete();
      beat_at.delete();
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= '0;
      m_axi_rlast <= 1'b0;
      ar_waiting <= 1'b0;
      ar_id_held <= '0;
      ar_addr_held <= '0;
    end else begin
      int ready_list[$];
      int pick;
      bit [55:0] addr;
      bit [1:0] resp;
      ready_list.delete();

      // R handshake
      if (m_axi_rvalid) begin
        if (!m_axi_rready) begin
          protocol_error("RREADY low with RVALID high");
        end else begin
          foreach (inflight[k]) begin
            if (inflight[k].sending) begin
              inflight[k].rec.r_cycle = cycle;
              log.push_back(inflight[k].rec);
              inflight.delete(k);
              break;
            end
          end
          m_axi_rvalid <= 1'b0;
        end
      end

      // AR stability while waiting for ARREADY
      if (ar_waiting) begin
        if (!m_axi_arvalid || m_axi_arid != ar_id_held || m_axi_araddr != ar_addr_held)
          protocol_error("AR changed or dropped before its handshake");
      end
      ar_waiting   <= m_axi_arvalid && !m_axi_arready;
      ar_id_held   <= m_axi_arid;
      ar_addr_held <= m_axi_araddr;

      // AR handshake
      if (m_axi_arvalid && m_axi_arready) begin
        inflight_t entry;
        vt_beat_t place;
        check_ar();
        entry.rec.id = m_axi_arid;
        entry.rec.addr = m_axi_araddr;
        entry.rec.ar_cycle = cycle;
        entry.rec.r_cycle = 0;
        entry.rec.resp = RESP_OKAY;
        entry.due = cycle + 64'(lat_min) + 64'(draw(lat_max - lat_min + 1));
        entry.sending = 0;
        entry.placed = 0;
        if (beat_at.exists(m_axi_araddr[55:3])) begin
          place = beat_at[m_axi_araddr[55:3]];
          if (place.ar_by > cycle) begin
            entry.due = (place.beat > cycle + 1) ? place.beat - 1 : cycle;
            entry.placed = 1;
          end
          if (place.once || place.ar_by <= cycle) beat_at.delete(m_axi_araddr[55:3]);
        end
        entry.held = data_at_ar && image != null;
        entry.data = '0;
        if (entry.held)
          entry.data = {
            image.read({m_axi_araddr[55:4], 4'h8}), image.read({m_axi_araddr[55:4], 4'h0})
          };
        inflight.push_back(entry);
        reads++;
        if (inflight.size() > max_outstanding) max_outstanding = inflight.size();
      end

      // next R beat: the placed read due first, else any due read at random
      if (!m_axi_rvalid || m_axi_rready) begin
        pick = -1;
        foreach (inflight[k])
        if (!inflight[k].sending && inflight[k].placed && inflight[k].due <= cycle &&
            (pick < 0 || inflight[k].due < inflight[pick].due))
          pick = k;
        if (pick < 0)
          foreach (inflight[k])
          if (!inflight[k].sending && inflight[k].due <= cycle) ready_list.push_back(k);
        if (pick < 0 && ready_list.size() != 0 && draw(100) >= r_gap_pct)
          pick = ready_list[draw(ready_list.size())];
        if (pick >= 0) begin
          addr = inflight[pick].rec.addr;
          resp = RESP_OKAY;
          if (image != null && image.error_resp.exists(addr[55:3])) begin
            resp = image.error_resp[addr[55:3]];
          end else if (error_per_mille != 0 && draw(1000) < error_per_mille) begin
            resp = error_kind;
            if (image != null) image.note_random_error(addr);
          end
          if (resp != RESP_OKAY) errors_sent++;
          inflight[pick].sending  = 1;
          inflight[pick].rec.resp = resp;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= inflight[pick].rec.id;
          m_axi_rresp <= resp;
          m_axi_rlast <= 1'b1;
          if (image == null || resp != RESP_OKAY) m_axi_rdata <= '0;
          else if (inflight[pick].held) m_axi_rdata <= inflight[pick].data;
          else m_axi_rdata <= {image.read({addr[55:4], 4'h8}), image.read({addr[55:4], 4'h0})};
        end
      end

      m_axi_arready <= draw(100) >= ar_stall_pct;
    end
  end
  // verilator lint_on BLKSEQ

endmodule
