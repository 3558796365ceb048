// ============================================================================
// canc_bench.svh : reference helpers shared by tb_echo and tb_next
// ============================================================================

// Included inside the bench module after its reference state. The bench
// declares BenchName, the kind_e enum ending in KindCount, OwnBase (the taps
// of its unit), ForeignBase (the other canceller of the pair, never answered)
// and OtherBase (the same canceller of another pair).

  // ==========================================================================
  // Arithmetic of the reference
  // ==========================================================================

  function automatic bit sat_hit(input longint value, input int width);
    return sat(value, width) != value;
  endfunction

  // strobe period and DAC delay in clocks
  function automatic int period_of(input rate_e rate);
    case (rate)
      Rate10G: return 1;
      Rate5G:  return 2;
      default: return 4;
    endcase
  endfunction

  function automatic int dac_delay_of(input rate_e rate);
    return (rate == Rate2G5) ? 8 : 4;
  endfunction

  function automatic longint pam16_code();
    return 32 * (2 * longint'($urandom_range(15, 0)) - 15);
  endfunction

  function automatic longint random_signed(input int width);
    return sext(longint'({$urandom, $urandom}), width);
  endfunction

  // ==========================================================================
  // Errors and symbols
  // ==========================================================================

  int kind_errors [KindCount];

  task automatic fail(input kind_e kind, input string what);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] <= 6) $display("%s: cycle %0d: %s", BenchName, cycle, what);
  endtask

  function automatic longint symbol_of(input longint m);
    if (m < 0) return 0;
    if (!symbols.exists(m)) begin
      $display("%s: bench error, symbol %0d not sent", BenchName, m);
      $finish;
    end
    return symbols[m];
  endfunction

  // ==========================================================================
  // Bus requests
  // ==========================================================================

  task automatic bus_write(input logic [CbusAddrWidth-1:0] addr, input logic [31:0] data);
    bus_queue.push_back('{valid: 1'b1, write: 1'b1, addr: addr, wdata: data});
  endtask

  task automatic bus_read(input logic [CbusAddrWidth-1:0] addr);
    bus_queue.push_back('{valid: 1'b1, write: 1'b0, addr: addr, wdata: $urandom});
  endtask

  // tap with filter bits of up to 2^14 and random bits above the 26 stored
  function automatic logic [31:0] random_tap();
    logic [31:0] word;
    word = $urandom;
    word[25:0] = 26'(random_signed(23));
    return word;
  endfunction

  function automatic int tap_of(input logic [CbusAddrWidth-1:0] addr);
    if (addr >= OwnBase && addr < OwnBase + Taps) return int'(addr - OwnBase);
    return -1;
  endfunction

  // coefficient bus plan of one cycle
  task automatic plan_bus();
    if (cycle == 10) begin
      for (int k = 0; k < Taps; k++) bus_write(OwnBase + 13'(k), random_tap());
      for (int k = 0; k < Taps; k++) bus_read(OwnBase + 13'(k));
      bus_read(OtherBase + 13'd3);
      bus_read(ForeignBase);
    end
    if (cycle % 600 == 300) begin
      bus_write(OwnBase + 13'($urandom_range(Taps - 1, 0)), random_tap());
      bus_read(OwnBase + 13'($urandom_range(Taps - 1, 0)));
    end
    // a write and a read that meet the update of their tap
    if (epoch >= 2
        && (cycle - epoch_start[epoch]) % (period_of(epoch_rate[epoch]) * 400) == 17) begin
      bus_write(OwnBase + 13'((cycle + bus_queue.size() + 1) % CancBlocks * Block), random_tap());
      bus_read(OwnBase + 13'((cycle + bus_queue.size() + 1) % CancBlocks * Block));
    end
    if (cycle == epoch_start[Epochs - 1] + 40) begin
      bus_write(OwnBase + 13'd5, 32'((longint'(1) <<< 25) - 4096));
      bus_write(OwnBase + 13'd2, 32'(-(longint'(1) <<< 25) + 4096));
    end
    if (vectors_end > 0 && cycle == vectors_end + 40) begin
      for (int k = 0; k < Taps; k++) bus_read(OwnBase + 13'(k));
    end
  endtask

  // bus answers of one cycle
  task automatic check_bus();
    if (rsp_at.exists(cycle)) begin
      if (cbus_rsp !== rsp_at[cycle]) begin
        fail(KindBus, $sformatf("bus read of 0x%h: hit %b data 0x%h, expected hit %b data 0x%h",
                                req_at[cycle - CbusLatency].addr, cbus_rsp.hit, cbus_rsp.rdata,
                                rsp_at[cycle].hit, rsp_at[cycle].rdata));
      end
      reads++;
      rsp_at.delete(cycle);
    end else if (!req_at.exists(cycle - CbusLatency) && cbus_rsp !== '0) begin
      fail(KindBus, "bus answer without a request");
    end
  endtask
