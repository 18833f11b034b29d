// =============================================================================
// tb_lane.svh : lane model and PHY model between two tops
// =============================================================================

class tb_lane_model;
  int unsigned      dir;
  localparam int unsigned Depth = 512;

  // Knobs
  int unsigned      delay = 96;
  int unsigned      skew[Lanes];
  int unsigned      lane_map[Lanes];
  int unsigned      gap_pct;
  int unsigned      lock_delay[Lanes];
  bit               killed[Lanes];

  // Delay lines, indexed by transmit physical lane
  bit [LaneW-1:0]   line_data[Lanes][Depth];
  bit               line_valid[Lanes][Depth];
  bit [LaneW-1:0]   elastic_data[Lanes][$];
  int unsigned      wr_ptr;
  longint           lock_start;

  // Corruption requests
  int               corrupt_seq = -1;
  int unsigned      corrupt_idle_count;
  int unsigned      corrupt_done;
  longint           corrupt_cycles[$];

  // Drive values, indexed by receive physical lane
  bit [Lanes*LaneW-1:0] rx_data;
  bit [Lanes-1:0]   rx_valid;
  bit [Lanes-1:0]   rx_lock;
  bit               rx_ready;

  function new(int unsigned dir);
    this.dir = dir;
    for (int n = 0; n < Lanes; n++) begin
      lane_map[n]   = n;
      lock_delay[n] = 20 + n;
    end
  endfunction

  function void randomize_skew(int unsigned max_skew);
    for (int n = 0; n < Lanes; n++) skew[n] = $urandom % (max_skew + 1);
  endfunction

  function void reverse_lanes();
    for (int n = 0; n < Lanes; n++) lane_map[n] = Lanes - 1 - n;
  endfunction

  function void kill(int unsigned lane);
    killed[lane] = 1;
  endfunction

  function void restart_lock(longint cycle);
    lock_start = cycle;
  endfunction

  // Flips one payload or CRC bit, so that lane 0 never looks like training
  function void corrupt_column(ref bit [FlitW-1:0] column, input longint cycle);
    int unsigned lane = 1 + ($urandom % (Lanes - 1));
    int unsigned bit_index = $urandom % LaneW;
    column[lane*LaneW+bit_index] = !column[lane*LaneW+bit_index];
    corrupt_done++;
    corrupt_cycles.push_back(cycle);
  endfunction

  function void step(longint cycle, bit tx_valid, bit [FlitW-1:0] tx_data);
    bit [FlitW-1:0] column = tx_data;
    bit [3:0] ftype = tx_data[3:0];
    bit [SeqW-1:0] seq = tx_data[13:4];

    // Targeted corruption (x8 columns)
    if (tx_valid && corrupt_seq >= 0 && (ftype == FT_DATA || ftype == FT_DATA_NAK) &&
        seq == SeqW'(corrupt_seq)) begin
      corrupt_column(column, cycle);
      corrupt_seq = -1;
    end else if (tx_valid && corrupt_idle_count > 0 && (ftype == FT_IDLE)) begin
      corrupt_column(column, cycle);
      corrupt_idle_count--;
    end

    // Delay lines
    for (int n = 0; n < Lanes; n++) begin
      line_data[n][wr_ptr]  = column[n*LaneW+:LaneW];
      line_valid[n][wr_ptr] = tx_valid;
    end

    // Receive side: word leaves the delay line, then the elastic queue
    for (int n = 0; n < Lanes; n++) begin
      int unsigned rx_lane = lane_map[n];
      int unsigned age = delay - 1 + skew[n];
      int unsigned rd_ptr = (wr_ptr + Depth - age) % Depth;
      bit gap;
      if (line_valid[n][rd_ptr]) elastic_data[n].push_back(line_data[n][rd_ptr]);
      gap = gap_pct != 0 && elastic_data[n].size() > 0 &&
            elastic_data[n].size() + skew[n] < 16 && ($urandom % 100) < gap_pct;
      if (killed[n]) begin
        rx_valid[rx_lane] = 0;
        rx_data[rx_lane*LaneW+:LaneW] = {$urandom, $urandom};
        elastic_data[n].delete();
      end else if (elastic_data[n].size() > 0 && !gap) begin
        rx_valid[rx_lane] = 1;
        rx_data[rx_lane*LaneW+:LaneW] = elastic_data[n].pop_front();
      end else begin
        rx_valid[rx_lane] = 0;
      end
      rx_lock[rx_lane] = !killed[n] && (cycle - lock_start > lock_delay[n]);
    end
    rx_ready = (cycle - lock_start > 8);
    wr_ptr = (wr_ptr + 1) % Depth;
  endfunction
endclass
