`timescale 1ns / 10ps

module tb_gate;

  reg clk = 1'b0;
  reg rst_n;

  reg s_axis_tvalid = 1'b0;
  reg [31:0] s_axis_tdata = 32'd0;
  reg [3:0] s_axis_tid = 4'd0;
  reg m_axis_tready = 1'b1;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [15:0] apb_paddr = 16'd0;
  reg [31:0] apb_pwdata = 32'd0;

  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [31:0] m_axis_tdata;
  wire [3:0] m_axis_tid;
  wire [37:0] m_axis_tuser;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

`ifdef GATE_NONCOHERENT
  pg_cpm_demod #(
      .COHERENT(1'b0)
  ) dut (
`else
  pg_cpm_demod dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tid(s_axis_tid),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tid(m_axis_tid),
      .m_axis_tuser(m_axis_tuser),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // the netlist has no delays, so inputs change 0.2 ns after an edge and outputs are sampled 0.2 ns before one
  always #1 clk = ~clk;

  integer reset_cycles = 16;
  integer x_cycles = 0;
  integer max_cycles = 2000000;
  integer cycle = 0;
  integer released_at = -1;
  integer errors = 0;
  reg [8*512-1:0] stimulus_path;
  reg [8*512-1:0] seen_path;
  integer seen_file = 0;

  // handshakes seen before the last edge
  reg sample_fire = 1'b0;
  reg apb_done = 1'b0;
  reg [31:0] apb_data_seen = 32'd0;
  reg apb_error_seen = 1'b0;
  integer beats_seen = 0;
  integer last_beat = -1;
  integer last_sample = -1;
  integer tready_rise = -1;

  // unknown control outputs
  integer x_count = 0;
  integer first_x_cycle = -1;
  string first_x_name = "";
  integer x_seen_tready = -1;
  integer x_seen_tvalid = -1;
  integer x_seen_pready = -1;
  integer x_seen_pslverr = -1;
  integer x_seen_irq = -1;
  integer x_seen_payload = -1;

  task automatic error(input string message);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("  error at cycle %0d: %0s", cycle, message);
    end
  endtask

  task automatic note_x(input string name, inout integer first_seen);
    begin
      x_count = x_count + 1;
      if (first_seen < 0) first_seen = cycle - released_at;
      if (first_x_cycle < 0) begin
        first_x_cycle = cycle - released_at;
        first_x_name = name;
      end
    end
  endtask

  always @(negedge clk) begin
    #0.8;
    if (released_at >= 0) begin
      if (^s_axis_tready === 1'bx) note_x("s_axis_tready", x_seen_tready);
      if (^m_axis_tvalid === 1'bx) note_x("m_axis_tvalid", x_seen_tvalid);
      if (^apb_pready === 1'bx) note_x("apb_pready", x_seen_pready);
      if (^apb_pslverr === 1'bx) note_x("apb_pslverr", x_seen_pslverr);
      if (^irq === 1'bx) note_x("irq", x_seen_irq);
      if (m_axis_tvalid === 1'b1 && ^{m_axis_tdata, m_axis_tid, m_axis_tuser} === 1'bx)
        note_x("m_axis payload", x_seen_payload);
      if (tready_rise < 0 && s_axis_tready === 1'b1) tready_rise = cycle - released_at;
    end
    sample_fire = s_axis_tvalid && s_axis_tready === 1'b1;
    apb_done = apb_psel && apb_penable && apb_pready === 1'b1;
    apb_data_seen = apb_prdata;
    apb_error_seen = apb_pslverr;
    if (released_at >= 0 && m_axis_tvalid === 1'b1 && m_axis_tready) begin
      beats_seen = beats_seen + 1;
      last_beat = cycle - released_at;
      if (seen_file != 0) $fdisplay(seen_file, "%h %h %h", m_axis_tid, m_axis_tdata, m_axis_tuser);
    end
  end

  // output backpressure, low one cycle in eight from a fixed LFSR
  reg [15:0] lfsr = 16'hACE1;
  always @(posedge clk) begin
    #0.2;
    if (released_at >= 0 && seen_file != 0) begin
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      m_axis_tready = lfsr[2:0] != 3'd0;
    end
  end

  task automatic tick;
    begin
      @(posedge clk);
      cycle = cycle + 1;
      #0.2;
      if (cycle % 2000 == 0) $display("tb_gate: cycle %0d", cycle);
      if (cycle > max_cycles) begin
        error("cycle limit reached");
        finish();
      end
    end
  endtask

  task automatic apb(input write, input [15:0] address, input [31:0] data, output [31:0] read_data,
                     output read_error);
    integer waits;
    begin
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = write;
      apb_paddr = address;
      apb_pwdata = data;
      tick();
      apb_penable = 1'b1;
      waits = 0;
      tick();
      while (!apb_done && waits < 64) begin
        waits = waits + 1;
        tick();
      end
      if (!apb_done) error("APB transfer never completed");
      read_data = apb_data_seen;
      read_error = apb_error_seen;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
    end
  endtask

  task automatic apb_write(input [15:0] address, input [31:0] data, input expect_error);
    reg [31:0] ignored;
    reg failed;
    begin
      apb(1'b1, address, data, ignored, failed);
      if (failed !== expect_error)
        error($sformatf("write %04h: pslverr %b, expected %b", address, failed, expect_error));
    end
  endtask

  task automatic apb_read(input [15:0] address, output [31:0] data);
    reg failed;
    begin
      apb(1'b0, address, 32'd0, data, failed);
      if (failed !== 1'b0) error($sformatf("read %04h: pslverr %b", address, failed));
      if (^data === 1'bx) error($sformatf("read %04h: data %h has unknown bits", address, data));
    end
  endtask

  task automatic send(input [3:0] channel, input [31:0] data);
    integer waits;
    begin
      s_axis_tvalid = 1'b1;
      s_axis_tid = channel;
      s_axis_tdata = data;
      waits = 0;
      tick();
      while (!sample_fire && waits < 1000) begin
        waits = waits + 1;
        tick();
      end
      if (!sample_fire) error("input beat never accepted");
      last_sample = cycle - released_at;
      s_axis_tvalid = 1'b0;
    end
  endtask

  task automatic reset_from_x;
    begin
      rst_n = 1'b0;
      repeat (reset_cycles) tick();
      rst_n = 1'b1;
      released_at = cycle;
    end
  endtask

  task automatic report_x;
    begin
      if (x_seen_tready >= 0) $display("  s_axis_tready unknown first at cycle %0d after release", x_seen_tready);
      if (x_seen_tvalid >= 0) $display("  m_axis_tvalid unknown first at cycle %0d after release", x_seen_tvalid);
      if (x_seen_pready >= 0) $display("  apb_pready unknown first at cycle %0d after release", x_seen_pready);
      if (x_seen_pslverr >= 0) $display("  apb_pslverr unknown first at cycle %0d after release", x_seen_pslverr);
      if (x_seen_irq >= 0) $display("  irq unknown first at cycle %0d after release", x_seen_irq);
      if (x_seen_payload >= 0) $display("  m_axis payload unknown with tvalid first at cycle %0d after release",
                                        x_seen_payload);
    end
  endtask

  task automatic finish;
    begin
      if (seen_file != 0) $fclose(seen_file);
      report_x();
      if (x_count != 0)
        $display("tb_gate: FAIL, %0s unknown at cycle %0d after reset release (%0d unknown samples)",
                 first_x_name, first_x_cycle, x_count);
      if (errors != 0) $display("tb_gate: FAIL, %0d errors", errors);
      if (x_count == 0 && errors == 0)
        $display("tb_gate: PASS, %0d cycles after reset release, control outputs known at every cycle, %0d beats",
                 cycle - released_at, beats_seen);
      $finish;
      // in Verilator the calling process runs on after $finish until it next waits
      wait (1'b0);
    end
  endtask

  // gate-x: reset from X, then register accesses and dropped beats while every control output is checked
  task automatic run_x;
    reg [31:0] data;
    begin
      reset_from_x();
      repeat (4) tick();
      apb_read(16'h0000, data);
      if (data !== 32'h50474350) error($sformatf("ID reads %h", data));
      apb_read(16'h0004, data);
      if (data !== 32'h00001001) error($sformatf("BUILD reads %h", data));
      apb_read(16'h1084, data);
      apb_read(16'h0014, data);
      apb_write(16'h0008, 32'h1, 1'b1);
      apb_write(16'h0010, 32'hFF, 1'b0);
      send(4'd3, 32'h1234_5678);
      send(4'd12, 32'h8765_4321);
      while (cycle - released_at < x_cycles) tick();
      $display("tb_gate: s_axis_tready first high at cycle %0d after reset release", tready_rise);
      finish();
    end
  endtask

  // gate-sim: replay of the stimulus file
  task automatic run_stimulus;
    integer file;
    integer fields;
    integer lines;
    reg [7:0] op;
    reg [31:0] address, value, mask, limit, data;
    integer polls;
    begin
      file = $fopen(stimulus_path, "r");
      if (file == 0) begin
        error("cannot open the stimulus file");
        finish();
      end
      seen_file = $fopen(seen_path, "w");
      if (seen_file == 0) begin
        error("cannot write the beat file");
        finish();
      end
      reset_from_x();
      lines = 0;
      forever begin
        fields = $fscanf(file, " %c", op);
        if (fields != 1) begin
          error("stimulus ends without its end line");
          finish();
        end
        lines = lines + 1;
        case (op)
          "w": begin
            fields = $fscanf(file, "%h %h", address, value);
            if (fields != 2) error($sformatf("unparsed stimulus line %0d", lines));
            apb_write(address[15:0], value, 1'b0);
          end
          "r": begin
            fields = $fscanf(file, "%h %h %h", address, mask, value);
            if (fields != 3) error($sformatf("unparsed stimulus line %0d", lines));
            apb_read(address[15:0], data);
            if ((data & mask) !== value)
              error($sformatf("read %04h: %h under mask %h, expected %h", address[15:0], data, mask, value));
          end
          "p": begin
            fields = $fscanf(file, "%h %h %h %h", address, mask, value, limit);
            if (fields != 4) error($sformatf("unparsed stimulus line %0d", lines));
            polls = 0;
            apb_read(address[15:0], data);
            while ((data & mask) !== value && polls < limit) begin
              polls = polls + 1;
              apb_read(address[15:0], data);
            end
            if ((data & mask) !== value)
              error($sformatf("poll of %04h: %h under mask %h after %0d reads, expected %h", address[15:0], data,
                              mask, polls + 1, value));
          end
          "s": begin
            fields = $fscanf(file, "%h %h %h", limit, address, data);
            if (fields != 3) error($sformatf("unparsed stimulus line %0d", lines));
            repeat (limit) tick();
            send(address[3:0], data);
          end
          "i": begin
            fields = $fscanf(file, "%h", limit);
            if (fields != 1) error($sformatf("unparsed stimulus line %0d", lines));
            repeat (limit) tick();
          end
          "e": begin
            $display("tb_gate: %0d stimulus lines replayed, last input beat at cycle %0d, last output beat at cycle %0d",
                     lines, last_sample, last_beat);
            finish();
          end
          default: begin
            error($sformatf("unknown stimulus operation at line %0d", lines));
            finish();
          end
        endcase
      end
    end
  endtask

  initial begin
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("x_cycles=%d", x_cycles)) begin
      run_x();
    end else if ($value$plusargs("stimulus=%s", stimulus_path) && $value$plusargs("seen=%s", seen_path)) begin
      run_stimulus();
    end else begin
      $display("tb_gate: FAIL, give +x_cycles=N or +stimulus=FILE +seen=FILE");
      $finish;
    end
  end

endmodule
