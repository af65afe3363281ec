// =============================================================================
// tb_dsk_part_port.svh : row-cache port model of B lines owed per window
// =============================================================================

  // A window misses the rows that its script item names from the cycle its
  // result is taken. The port returns one line per cycle, the oldest window
  // first. Rows that hold one of the 32 MSHRs show as fetched on the row
  // cache's output, so a window's fetched count is capped at 32 rows of
  // lines less the lines of the windows ahead of it, and its other lines
  // show as still to fetch, as when the row cache's probe has passed every
  // key. The counts per window parity leave a register as the row cache
  // drives them. While any line is missing no cluster issues, as if every
  // queued operation waited for one.
  localparam int PORT_MSHRS = 32;

  dsk_owed_t [1:0] owed_lines;
  int              port_next;
  int              port_row_lines;
  int              owe_parity   [$];
  int              owe_left     [$];
  int              owed_at_take [int];
  int              ahead_at_take[int];

  task automatic port_owe(input part_window w);
    if (w.port_lines > 0) begin
      owe_parity.push_back(w.number % 2);
      owe_left.push_back(w.port_lines);
    end
  endtask

  always @(posedge clk) begin
    int room;
    if (rst_n && u_dut.win_take) begin
      owed_at_take[int'(u_dut.next_win_r.window)] =
          int'(owed_lines[u_dut.next_win_r.window[0]].fetched);
      ahead_at_take[int'(u_dut.next_win_r.window)] =
          int'(owed_lines[u_dut.next_win_r.window[0]].ahead);
    end
    if (!rst_n || flush) begin
      owe_parity.delete();
      owe_left.delete();
    end else if (owe_left.size() > 0) begin
      owe_left[0]--;
      if (owe_left[0] == 0) begin
        void'(owe_parity.pop_front());
        void'(owe_left.pop_front());
      end
    end
    port_stall = owe_left.size() > 0;
    room = PORT_MSHRS * port_row_lines;
    for (int p = 0; p < 2; p++) owed_lines[p] <= '0;
    for (int i = 0; i < owe_left.size(); i++) begin
      int owed;
      owed = (owe_left[i] < room) ? owe_left[i] : room;
      room -= owed;
      owed_lines[owe_parity[i]].fetched <= OWED_W'(owed);
      owed_lines[owe_parity[i]].ahead   <= AHEAD_W'(owe_left[i] - owed);
    end
  end
