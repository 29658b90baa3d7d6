// Top-level testbench types and vector file reader

package erm_tb_pkg;

  `include "erm_dpas_defs.vh"

  localparam int TB_DATA_W = 512;
  localparam int TB_USER_W = 32;

  typedef struct packed {
    logic                 last;
    logic [7:0]           tid;
    logic [TB_DATA_W-1:0] data;
    logic [TB_USER_W-1:0] user;
  } tb_beat_t;

  typedef struct packed {
    logic                 last;
    logic [15:0]          user;
    logic [TB_DATA_W-1:0] data;
  } tb_result_t;

  // One instruction block of the vector file, beats given as index ranges
  typedef struct packed {
    logic [63:0] cmd;
    int          a_first;
    int          a_count;
    int          b_first;
    int          b_count;
    int          c_first;
    int          c_count;
    int          r_first;
    int          r_count;
  } tb_instr_t;

  function automatic tb_beat_t make_beat(logic last, logic [7:0] tid, logic [TB_DATA_W-1:0] data,
                                         logic [TB_USER_W-1:0] user = '0);
    tb_beat_t beat;
    beat.last = last;
    beat.tid  = tid;
    beat.data = data;
    beat.user = user;
    return beat;
  endfunction

  function automatic int cmd_rows(logic [63:0] cmd);
    return int'(cmd[ERM_CMD_REP_LSB+:ERM_CMD_REP_W]) + 1;
  endfunction

  function automatic logic [7:0] cmd_tag(logic [63:0] cmd);
    return cmd[ERM_CMD_TAG_LSB+:ERM_TAG_W];
  endfunction

  function automatic logic [3:0] cmd_fmt(logic [63:0] cmd);
    return cmd[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W];
  endfunction

  function automatic bit cmd_czero(logic [63:0] cmd);
    return cmd[ERM_CMD_CZERO_BIT];
  endfunction

  function automatic bit cmd_sr(logic [63:0] cmd);
    return cmd[ERM_CMD_SR_BIT];
  endfunction

  function automatic bit cmd_bt(logic [63:0] cmd);
    return cmd[ERM_CMD_BT_BIT];
  endfunction

  function automatic bit cmd_mx(logic [63:0] cmd);
    return cmd[ERM_CMD_MX_BIT];
  endfunction

  // Legal: no reserved bit of the build, a format of the build, and mx only
  // with a format that has block scales
  function automatic bit cmd_illegal(logic [63:0] cmd, int variant);
    bit known_fmt;
    bit bad_mx;
    logic [63:0] reserved;
    logic [3:0] fmt;
    fmt = cmd_fmt(cmd);
    bad_mx = 1'b0;
    if (variant == ERM_VARIANT_DP) begin
      known_fmt = fmt == ERM_FMT_FP64 || fmt == ERM_FMT_FP32;
      reserved  = ERM_CMD_RSVD_MASK_DP;
    end else begin
      known_fmt = fmt <= ERM_FMT_E2M3 || fmt == ERM_FMT_E3M2;
      reserved  = ERM_CMD_RSVD_MASK_LP;
      bad_mx = cmd_mx(cmd) && (fmt == ERM_FMT_BF16 || fmt == ERM_FMT_FP16 || fmt == ERM_FMT_INT4);
    end
    return ((cmd & reserved) != 64'd0) || !known_fmt || bad_mx;
  endfunction

  class tb_vectors;
    int         variant;
    string      name;
    tb_instr_t  instr   [$];
    tb_beat_t   a_beats [$];
    tb_beat_t   b_beats [$];
    tb_beat_t   c_beats [$];
    tb_result_t r_beats [$];
    int         errors;

    // Own flags of each result row, from sets that give them on every R line
    logic [ERM_FLAG_W-1:0] r_flags [$];
    int         r_flag_lines;

    function new(int variant_value);
      variant = variant_value;
    endfunction

    function bit is_hex(string text);
      foreach (text[i]) begin
        if (!((text[i] >= "0" && text[i] <= "9") || (text[i] >= "a" && text[i] <= "f") ||
              (text[i] >= "A" && text[i] <= "F")))
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function void complain(string path, int line_no, string text);
      $display("ERROR: %s:%0d: %s", path, line_no, text);
      errors++;
    endfunction

    // Returns the number of format errors, a missing file counts as one
    function int load(string path);
      int    fd;
      int    line_no;
      int    fields;
      string line;
      string kind;
      string word;
      int    last;
      logic [7:0] tid;
      logic [15:0] ruser;
      string flags_text;
      logic [ERM_FLAG_W-1:0] flags;
      logic [TB_USER_W-1:0] user;
      string user_text;
      int    user_digits;
      logic [63:0] cmd;
      logic [TB_DATA_W-1:0] data;
      tb_instr_t blk;

      errors = 0;
      r_flag_lines = 0;
      name = "";
      fd = $fopen(path, "r");
      if (fd == 0) begin
        complain(path, 0, "cannot open vector file");
        return errors;
      end

      line_no = 0;
      forever begin
        if ($fgets(line, fd) == 0) break;
        line_no++;
        kind   = "";
        fields = $sscanf(line, "%s", kind);
        if (fields < 1 || kind.len() == 0 || kind.substr(0, 0) == "#") continue;
        if (name == "" && kind != "T") begin
          complain(path, line_no, "first line must be T <name>");
          break;
        end

        data = '0;
        case (kind)
          "T": begin
            fields = $sscanf(line, "%s %s", kind, word);
            if (fields != 2 || name != "") complain(path, line_no, "bad T line");
            else name = word;
          end
          "I": begin
            fields = $sscanf(line, "%s %h", kind, cmd);
            if (fields != 2) complain(path, line_no, "bad I line");
            blk = '0;
            blk.cmd = cmd;
            blk.a_first = a_beats.size();
            blk.b_first = b_beats.size();
            blk.c_first = c_beats.size();
            blk.r_first = r_beats.size();
            instr.push_back(blk);
          end
          "A", "B", "C": begin
            // A and B may end with TUSER, 4 or 8 hex digits, zero when absent
            // $sscanf returns -1 in our simulator, not the count so far, when
            // the line ends before the format does, so each length is tried alone
            user_text = "";
            user = '0;
            fields = $sscanf(line, "%s %d %h %h", kind, last, tid, data);
            if (fields == 4 && $sscanf(line, "%s %d %h %h %s %s", kind, last, tid, data, user_text,
                                       word) == 6) begin
              complain(path, line_no, "operand line with too many fields");
              fields = 0;
            end else if (fields == 4 &&
                         $sscanf(line, "%s %d %h %h %s", kind, last, tid, data, user_text) == 5) begin
              user_digits = (kind == "A") ? ERM_A_USER_W / 4 : (kind == "B") ? ERM_B_USER_W / 4 : 0;
              if (user_text.len() != user_digits || !is_hex(user_text)) begin
                complain(path, line_no, {"bad TUSER field ", user_text});
                fields = 0;
              end else begin
                void'($sscanf(user_text, "%h", user));
              end
            end
            if (fields != 4 || instr.size() == 0) begin
              complain(path, line_no, "bad operand line");
            end else if (kind == "A") begin
              a_beats.push_back(make_beat(last[0], tid, data, user));
              instr[$].a_count++;
            end else if (kind == "B") begin
              b_beats.push_back(make_beat(last[0], tid, data, user));
              instr[$].b_count++;
            end else begin
              c_beats.push_back(make_beat(last[0], tid, data));
              instr[$].c_count++;
            end
          end
          "R": begin
            // Row flags may follow, one hex digit
            flags_text = "";
            flags = '0;
            fields = $sscanf(line, "%s %d %h %h", kind, last, ruser, data);
            if (fields == 4 && $sscanf(line, "%s %d %h %h %s %s", kind, last, ruser, data, flags_text,
                                       word) == 6) begin
              fields = 0;
            end else if (fields == 4 &&
                         $sscanf(line, "%s %d %h %h %s", kind, last, ruser, data, flags_text) == 5) begin
              if (flags_text.len() != 1 || !is_hex(flags_text)) fields = 0;
              else void'($sscanf(flags_text, "%h", flags));
              r_flag_lines++;
            end
            if (fields != 4 || instr.size() == 0) begin
              complain(path, line_no, "bad R line");
            end else begin
              r_beats.push_back({last[0], ruser, data});
              r_flags.push_back(flags);
              instr[$].r_count++;
            end
          end
          default: complain(path, line_no, {"unknown line kind ", kind});
        endcase
      end
      $fclose(fd);

      if (name == "") complain(path, line_no, "no T line");
      if (instr.size() == 0) complain(path, line_no, "no instruction");
      if (r_flag_lines != 0 && r_flag_lines != r_beats.size())
        complain(path, line_no, "row flags on some R lines only");
      return errors;
    endfunction

    // Packet framing of one operand port as the interface describes it:
    // every packet is matched against the oldest instruction still waiting
    // for the port. Returns the PROTO_STATUS bits the stream must set, and
    // counts a packet left over with no instruction to take it as an error.
    function logic [ERM_PE_W-1:0] port_errors(int port, int short_bit, int long_bit, int stray_bit);
      logic [ERM_PE_W-1:0] bits;
      tb_beat_t beats[$];
      int want[$];
      int wait_index;
      int first;
      int length;

      bits = '0;
      foreach (instr[i]) begin
        case (port)
          0: want.push_back(cmd_rows(instr[i].cmd));
          1: want.push_back((variant == ERM_VARIANT_DP) ? ERM_B_BEATS_DP : ERM_B_BEATS_LP);
          default: if (!cmd_czero(instr[i].cmd)) want.push_back(cmd_rows(instr[i].cmd));
        endcase
      end
      if (port == 0) beats = a_beats;
      else if (port == 1) beats = b_beats;
      else beats = c_beats;

      wait_index = 0;
      first = 0;
      while (first < beats.size()) begin
        length = 0;
        while (first + length < beats.size() && !beats[first+length].last) length++;
        length++;
        if (first + length > beats.size()) begin
          $display("ERROR: vectors: port %0d ends inside a packet", port);
          errors++;
        end
        if (wait_index >= want.size()) begin
          $display("ERROR: vectors: port %0d has a packet that no instruction takes", port);
          errors++;
          break;
        end

        if (beats[first].tid != expected_tid(port, wait_index)) begin
          bits[stray_bit] = 1'b1;
        end else begin
          if (length < want[wait_index]) bits[short_bit] = 1'b1;
          if (length > want[wait_index]) bits[long_bit] = 1'b1;
          wait_index++;
        end
        first += length;
      end

      if (wait_index != want.size()) begin
        $display("ERROR: vectors: port %0d leaves %0d instructions without a packet", port,
                 want.size() - wait_index);
        errors++;
      end
      return bits;
    endfunction

    // Tag of the n-th instruction that needs the port
    function logic [7:0] expected_tid(int port, int n);
      int seen;
      seen = 0;
      foreach (instr[i]) begin
        if (port != 2 || !cmd_czero(instr[i].cmd)) begin
          if (seen == n) return cmd_tag(instr[i].cmd);
          seen++;
        end
      end
      return 8'h00;
    endfunction

    function logic [ERM_PE_W-1:0] proto_expect();
      logic [ERM_PE_W-1:0] bits;
      bits = '0;
      foreach (instr[i]) begin
        if (cmd_illegal(instr[i].cmd, variant)) bits[ERM_PE_ILLEGAL] = 1'b1;
      end
      bits |= port_errors(0, ERM_PE_A_SHORT, ERM_PE_A_LONG, ERM_PE_A_STRAY);
      bits |= port_errors(1, ERM_PE_B_SHORT, ERM_PE_B_LONG, ERM_PE_B_STRAY);
      bits |= port_errors(2, ERM_PE_C_SHORT, ERM_PE_C_LONG, ERM_PE_C_STRAY);
      return bits;
    endfunction
  endclass

endpackage
