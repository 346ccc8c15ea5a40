// Top-level testbench common body

  logic clk = 1'b0;
  always #1.0015 clk = ~clk;

  mrm_tb_if tb (.clk(clk));

  // Time base: the block leaves reset on the second rising edge after
  // rst_n rises, and cycle 0 is the cycle that follows that edge.
  logic [1:0] release_count;
  always @(posedge clk or negedge tb.rst_n) begin
    if (!tb.rst_n) begin
      release_count <= 2'd0;
      tb.run <= 1'b0;
      tb.cycle <= 0;
    end else if (!tb.run) begin
      release_count <= release_count + 2'd1;
      if (release_count == 2'd1) tb.run <= 1'b1;
    end else begin
      tb.cycle <= tb.cycle + 1;
    end
  end

  LiteHost host;
  MemSlave memory;
  Scoreboard board;
  string dir;
  longint max_cycles;
  longint total_cycles = 0;

  // Watchdog
  always @(posedge clk) begin
    if (total_cycles > max_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", total_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Values that the program keeps to check later: registers, record fields,
  // the cycle of the last descriptor push and of timed writes
  longint values[string];
  int value_checks = 0;
  int value_misses = 0;

  // Jobs seen by the register program, for functional coverage
  JobDesc desc_stage;
  JobDesc pushed[int];
  bit covered[int];
  int next_seq = 0;
  longint unsigned ring_base = 0;
  int ring_size = RING_SIZE_RESET;

  // Cycle of the last push, the cycle after it at which irq last rose, and
  // the cycle in which the last timed write was taken
  longint push_cycle = -1;
  longint irq_mark = -1;
  longint timed_cycle = -1;

  function automatic void forget_jobs();
    foreach (desc_stage[k]) desc_stage[k] = 32'd0;
    pushed.delete();
    covered.delete();
    next_seq  = 0;
    push_cycle = -1;
    ring_base = 0;
    ring_size = RING_SIZE_RESET;
  endfunction

  // Follow the descriptor staging, pushes and ring registers
  function automatic void note_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe,
                                     bit [1:0] resp);
    int word;
    if (resp != 2'b00) return;
    word = (int'(addr) - int'(A_DESC0)) >>> 2;
    if (int'(addr) >= int'(A_DESC0) && word < DESC_WORDS) begin
      for (int k = 0; k < 4; k++) if (strobe[k]) desc_stage[word][8*k+:8] = data[8*k+:8];
    end else if (addr == A_DESC_PUSH) begin
      values["push"] = host.accepted;
      push_cycle = host.accepted;
      foreach (desc_stage[k]) pushed[next_seq][k] = desc_stage[k];
      next_seq = (next_seq + 1) % 65536;
    end else if (addr == A_RING_BASE_LO) begin
      ring_base[31:0] = {data[31:6], 6'd0};
    end else if (addr == A_RING_BASE_HI) begin
      ring_base[63:32] = data;
    end else if (addr == A_RING_SIZE) begin
      ring_size = int'(data[15:0]);
    end
  endfunction

  // Sample every checked record once, with the descriptor of its job
  function automatic void cover_records(string name);
    int fd, n, kind, frame;
    longint unsigned addr, offset;
    bit [63:0] data, mask, beat;
    string line;
    int seq;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) return;
    while (next_line(fd, line)) begin
      n = $sscanf(line, "%h %h %h %d %d", addr, data, mask, kind, frame);
      if (n != 5) continue;
      offset = addr - ring_base;
      if (addr < ring_base || offset >= 64 * longint'(ring_size) || offset % 64 != 0) continue;
      if ((mask & RECORD_KEY_MASK) != RECORD_KEY_MASK || !memory.mem.exists(addr)) continue;
      beat = memory.mem[addr];
      seq  = int'(beat[15:0]);
      if (!pushed.exists(seq) || covered.exists(seq)) continue;
      cover_job(pushed[seq], beat[23:16], beat[41:32]);
      covered[seq] = 1;
    end
    $fclose(fd);
  endfunction

  task automatic apply_reset(int cycles);
    @(negedge clk);
    tb.rst_n = 1'b0;
    abandon_samples();
    host.idle();
    memory.mem.delete();
    memory.done.delete();
    memory.writes.delete();
    if (board != null) board.forget();
    forget_jobs();
    repeat (cycles) @(negedge clk);
    tb.rst_n = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (!tb.run || tb.cycle != 0) Log::error("testbench time base out of step after reset");
    $display("[%0d] reset released", tb.cycle);
  endtask

  task automatic poll(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, longint timeout);
    bit [31:0] data;
    bit [1:0] resp;
    longint start;
    start = tb.cycle;
    forever begin
      host.read(addr, data, resp);
      if (resp != 2'b00) Log::error($sformatf("poll of %h gave resp %0d", addr, resp));
      if ((data & mask) == value) break;
      if (tb.cycle - start > timeout) begin
        Log::error($sformatf(
                   "poll of %h for %h under mask %h timed out (last %h)", addr, value, mask, data));
        break;
      end
      repeat (8) @(negedge clk);
    end
  endtask

  task automatic wait_written(longint unsigned addr, longint timeout);
    longint start;
    start = tb.cycle;
    while (!memory.done.exists(
        addr
    )) begin
      @(negedge clk);
      if (tb.cycle - start > timeout) begin
        Log::error($sformatf("no write response for %h", addr));
        break;
      end
    end
  endtask

  // Fail a program line with fewer fields than its command needs
  function automatic void need_fields(int n, int want, int lines, string line);
    if (n < want)
      Log::error($sformatf("line %0d: %0d of %0d fields parsed: %s", lines, n < 0 ? 0 : n, want,
                           line));
  endfunction

  // A kept value ($name) or a number, decimal or with a 0x prefix
  function automatic longint term(string text, int lines);
    string name, digits;
    longint sign;
    if (text.len() > 1 && text[0] == "$") begin
      name = text.substr(1, text.len() - 1);
      if (!values.exists(name)) begin
        Log::error($sformatf("line %0d: no value kept as %s", lines, name));
        return 0;
      end
      return values[name];
    end
    sign = 1;
    digits = text;
    if (digits.len() > 1 && digits[0] == "-") begin
      sign = -1;
      digits = digits.substr(1, digits.len() - 1);
    end
    if (digits.len() > 2 && digits.substr(0, 1) == "0x")
      return sign * longint'(digits.substr(2, digits.len() - 1).atohex());
    return sign * longint'(digits.atoi());
  endfunction

  // Condition of a command: - always, $name when that value is not zero,
  // !$name when it is zero
  function automatic bit holds(string text, int lines);
    if (text == "-") return 1;
    if (text.len() > 1 && text[0] == "!") return term(text.substr(1, text.len() - 1), lines) == 0;
    return term(text, lines) != 0;
  endfunction

  // Bits lsb to lsb + width - 1 of a word
  function automatic longint field(bit [63:0] word, int lsb, int width);
    bit [63:0] mask;
    mask = (width >= 64) ? '1 : (64'd1 << width) - 1;
    return longint'((word >> lsb) & mask);
  endfunction

  // Check a kept value against another term plus an offset
  function automatic void check_value(string left, string op, string right, string add,
                                      int lines);
    longint observed, bound;
    bit pass;
    observed = term(left, lines);
    bound = term(right, lines) + term(add, lines);
    if (op == "eq") pass = observed == bound;
    else if (op == "le") pass = observed <= bound;
    else if (op == "ge") pass = observed >= bound;
    else begin
      Log::error($sformatf("line %0d: unknown relation %s", lines, op));
      return;
    end
    value_checks++;
    if (pass) begin
      $display("[%0d] %s = %0d, %s %s + %s = %0d", tb.cycle, left, observed, op, right, add, bound);
    end else begin
      value_misses++;
      Log::error($sformatf("line %0d: %s observed %0d, expected %s %s + %s = %0d", lines, left,
                           observed, op, right, add, bound));
    end
  endfunction

  // Run a program command that both builds share; known is 0 for any other
  task automatic run_common(string line, int lines, output bit known);
    int n;
    string name, other;
    bit [31:0] a, b, c;
    longint d;
    bit [31:0] data;
    bit [1:0] resp;
    known = 1;
    case (line.substr(0, 0))
      "W": begin
        bit [31:0] strobe;
        n = $sscanf(line, "W %h %h %d %h", a, b, c, strobe);
        need_fields(n, 3, lines, line);
        if (n < 4) strobe = 32'hF;
        host.write(a[11:0], b, strobe[3:0], resp);
        if (resp != c[1:0])
          Log::error($sformatf("line %0d: write %h resp %0d, expected %0d", lines, a, resp, c));
        note_write(a[11:0], b, strobe[3:0], resp);
      end
      "R": begin
        bit [31:0] mask;
        bit [31:0] want_resp;
        n = $sscanf(line, "R %h %h %h %d", a, b, mask, want_resp);
        need_fields(n, 4, lines, line);
        host.read(a[11:0], data, resp);
        if ((data & mask) != b || resp != want_resp[1:0])
          Log::error($sformatf(
                     "line %0d: read %h gave %h resp %0d, expected %h resp %0d",
                     lines,
                     a,
                     data & mask,
                     resp,
                     b,
                     want_resp
                     ));
      end
      "P": begin
        n = $sscanf(line, "P %h %h %h %d", a, b, c, d);
        need_fields(n, 4, lines, line);
        poll(a[11:0], b, c, d);
      end
      "D": begin
        n = $sscanf(line, "D %d", d);
        need_fields(n, 1, lines, line);
        repeat (int'(d)) @(negedge clk);
      end
      "B": begin
        bit [63:0] lo, hi;
        n = $sscanf(
            line,
            "B %d %d %d %h %h",
            memory.aw_ready_pct,
            memory.w_ready_pct,
            memory.b_delay_max,
            lo,
            hi
        );
        need_fields(n, 5, lines, line);
        memory.err_lo = lo;
        memory.err_hi = hi;
      end
      "K": begin
        longint target;
        n = $sscanf(line, "K %d", d);
        need_fields(n, 1, lines, line);
        target = memory.w_beats + d;
        while (memory.w_beats < target) @(negedge clk);
      end
      "T": begin
        bit [63:0] addr;
        n = $sscanf(line, "T %h %d", addr, d);
        need_fields(n, 2, lines, line);
        wait_written(addr, d);
      end
      "X": begin
        n = $sscanf(line, "X %d", d);
        need_fields(n, 1, lines, line);
        apply_reset(int'(d));
      end
      "C": begin
        string when;
        n = $sscanf(line, "C %s", name);
        need_fields(n, 1, lines, line);
        if ($sscanf(line, "C %s %s", name, when) != 2) when = "-";
        if (holds(when, lines)) begin
          void'(board.check(name));
          cover_records(name);
        end else begin
          $display("[%0d] %s not compared, because %s does not hold", tb.cycle, name, when);
        end
      end
      "A": begin
        string kept, reference;
        longint start;
        bit [31:0] want;
        n = $sscanf(line, "A %s %s %d %h %h %d", kept, reference, d, a, b, want);
        need_fields(n, 6, lines, line);
        start = term(reference, lines);
        host.write_at(start + d, a[11:0], b, resp);
        if (resp != want[1:0])
          Log::error($sformatf("line %0d: write %h resp %0d, expected %0d", lines, a, resp, want));
        note_write(a[11:0], b, 4'hF, resp);
        values[kept] = host.accepted;
        $display("[%0d] write %03h = %h taken in cycle %0d, %0d cycles from %s", tb.cycle, a, b,
                 host.accepted, host.accepted - start, reference);
      end
      "V": begin
        n = $sscanf(line, "V %s %h %d %d", name, a, b, c);
        need_fields(n, 4, lines, line);
        host.read(a[11:0], data, resp);
        if (resp != 2'b00) Log::error($sformatf("line %0d: read %h gave resp %0d", lines, a, resp));
        values[name] = field(64'(data), int'(b), int'(c));
        $display("[%0d] %s = %0d, from register %03h", tb.cycle, name, values[name], a);
      end
      "M": begin
        bit [63:0] addr;
        n = $sscanf(line, "M %s %h %d %d", name, addr, b, c);
        need_fields(n, 4, lines, line);
        if (!memory.mem.exists(addr)) begin
          Log::error($sformatf("line %0d: %h never written", lines, addr));
          values[name] = 0;
        end else begin
          values[name] = field(memory.mem[addr], int'(b), int'(c));
        end
        $display("[%0d] %s = %0d, from memory %h", tb.cycle, name, values[name], addr);
      end
      "Q": begin
        string left, op, right, add, when;
        n = $sscanf(line, "Q %s %s %s %s %s", left, op, right, add, when);
        need_fields(n, 5, lines, line);
        if (n == 5 && holds(when, lines)) check_value(left, op, right, add, lines);
      end
      "O": begin
        longint lead;
        n = $sscanf(line, "O %s %s %d", name, other, d);
        need_fields(n, 2, lines, line);

        // Take the second outcome alone when the last timed write came that
        // many cycles or more ahead of the irq rise kept by H
        lead = push_cycle + irq_mark - timed_cycle;
        if (n == 3 && (irq_mark < 0 || timed_cycle < 0))
          Log::error($sformatf("line %0d: no timed write or irq rise to compare", lines));
        if (n == 3 && lead >= d) begin
          $display("[%0d] timed write %0d cycles ahead of the irq rise, so only %s may match",
                   tb.cycle, lead, other);
          void'(board.check(other));
        end else begin
          board.check_either(name, other);
        end
        cover_records(name);
      end
      "H": begin
        longint start;
        n = $sscanf(line, "H %d", d);
        need_fields(n, 1, lines, line);
        if (tb.irq) Log::error($sformatf("line %0d: irq already high", lines));
        start = tb.cycle;
        while (!tb.irq && tb.cycle - start <= d) @(negedge clk);
        if (!tb.irq) begin
          Log::error($sformatf("line %0d: irq stayed low for %0d cycles", lines, d));
        end else begin
          irq_mark = tb.cycle - push_cycle;
          $display("[%0d] irq high %0d cycles after the push", tb.cycle, irq_mark);
        end
      end
      "Y": begin
        longint at;
        n = $sscanf(line, "Y %s %d %h %h %d", name, d, a, b, c);
        need_fields(n, 5, lines, line);
        at = push_cycle + d;
        if (name == "H") at += irq_mark;
        else if (name != "P") Log::error($sformatf("line %0d: no time reference %s", lines, name));
        if (push_cycle < 0 || (name == "H" && irq_mark < 0))
          Log::error($sformatf("line %0d: time reference %s not yet measured", lines, name));
        host.write_at(at, a[11:0], b, resp);
        timed_cycle = host.accepted;
        $display("[%0d] write of %h to %h taken in cycle %0d, %0d cycles after the push", tb.cycle,
                 b, a[11:0], host.accepted, host.accepted - push_cycle);
        if (resp != c[1:0])
          Log::error($sformatf("line %0d: write %h resp %0d, expected %0d", lines, a, resp, c));
        note_write(a[11:0], b, 4'hF, resp);
      end
      default: known = 0;
    endcase
  endtask
