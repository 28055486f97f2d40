// mdh_dv_pkg.sv: text helpers of the Meander-HDLC testbench (tokens, hex values, plusargs)
// shared by the bus-functional models and the harnesses.
`timescale 1ns / 1ps
package mdh_dv_pkg;

  // Splits a line at blanks; '#' starts a comment.
  function automatic void split_line(input string line, output string tokens[$]);
    int start;
    tokens = {};
    start  = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = (i < line.len()) ? line[i] : 8'h20;
      if (c == "#") begin
        c = 8'h20;
      end
      if (c == " " || c == "\t" || c == "\n" || c == 8'h0d) begin
        if (start >= 0) begin
          tokens.push_back(line.substr(start, i - 1));
        end
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
      if (i < line.len() && line[i] == "#") begin
        break;
      end
    end
  endfunction

  function automatic bit is_hex_digit(byte c);
    return (c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F");
  endfunction

  // Hex token, with or without 0x; ok = 0 on anything else.
  function automatic logic [31:0] hex_value(input string s, output bit ok);
    string digits;
    digits = s;
    if (digits.len() > 2 && digits[0] == "0" && (digits[1] == "x" || digits[1] == "X")) begin
      digits = digits.substr(2, digits.len() - 1);
    end
    ok = digits.len() > 0 && digits.len() <= 8;
    for (int i = 0; i < digits.len(); i++) begin
      if (!is_hex_digit(digits[i])) begin
        ok = 1'b0;
      end
    end
    return ok ? digits.atohex() : 32'h0;
  endfunction

  // Decimal token (optionally negative); ok = 0 on anything else.
  function automatic int dec_value(input string s, output bit ok);
    ok = s.len() > 0;
    for (int i = 0; i < s.len(); i++) begin
      if (!(s[i] >= "0" && s[i] <= "9") && !(i == 0 && s[i] == "-" && s.len() > 1)) begin
        ok = 1'b0;
      end
    end
    return ok ? s.atoi() : 0;
  endfunction

  // Real token such as 0.5, 12 or -3.25; ok = 0 on anything else.
  function automatic real real_value(input string s, output bit ok);
    int dots;
    ok   = s.len() > 0;
    dots = 0;
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ".") begin
        dots++;
      end else if (!(s[i] >= "0" && s[i] <= "9") && !(i == 0 && s[i] == "-" && s.len() > 1)) begin
        ok = 1'b0;
      end
    end
    if (dots > 1) begin
      ok = 1'b0;
    end
    return ok ? s.atoreal() : 0.0;
  endfunction

  // "+key=value" -> key, value; ok = 0 if the token is not a plusarg.
  function automatic void split_plusarg(input string tok, output string key, output string value,
                                        output bit ok);
    int eq;
    key = "";
    value = "";
    eq = -1;
    ok = tok.len() > 1 && tok[0] == "+";
    if (!ok) begin
      return;
    end
    for (int i = 1; i < tok.len(); i++) begin
      if (tok[i] == "=" && eq < 0) begin
        eq = i;
      end
    end
    if (eq < 0) begin
      key = tok.substr(1, tok.len() - 1);
    end else begin
      key   = tok.substr(1, eq - 1);
      value = (eq + 1 < tok.len()) ? tok.substr(eq + 1, tok.len() - 1) : "";
    end
  endfunction

  // "<prefix><n><suffix>" -> n; ok = 0 if key does not have that shape.
  function automatic int unsigned indexed_key(input string key, input string prefix,
                                              input string suffix, output bit ok);
    string middle;
    int    n;
    ok = key.len() > prefix.len() + suffix.len() && key.substr(0, prefix.len() - 1) == prefix &&
        (suffix.len() == 0 || key.substr(key.len() - suffix.len(), key.len() - 1) == suffix);
    if (!ok) begin
      return 0;
    end
    middle = key.substr(prefix.len(), key.len() - suffix.len() - 1);
    n = dec_value(middle, ok);
    if (n < 0) begin
      ok = 1'b0;
    end
    return ok ? n : 0;
  endfunction

  // Splits "a:b" at the first colon.
  function automatic void split_colon(input string s, output string left, output string right,
                                      output bit ok);
    ok = 1'b0;
    left = s;
    right = "";
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ":") begin
        left  = (i > 0) ? s.substr(0, i - 1) : "";
        right = (i + 1 < s.len()) ? s.substr(i + 1, s.len() - 1) : "";
        ok    = left.len() > 0 && right.len() > 0;
        return;
      end
    end
  endfunction

  // Splits "a:b:c" into its fields; ok = 0 unless there are n of them, none empty.
  function automatic void split_fields(input string s, input int n, output string fields[$],
                                       output bit ok);
    int start;
    fields = {};
    start  = 0;
    for (int i = 0; i <= s.len(); i++) begin
      if (i == s.len() || s[i] == ":") begin
        fields.push_back((i > start) ? s.substr(start, i - 1) : "");
        start = i + 1;
      end
    end
    ok = fields.size() == n;
    foreach (fields[i]) ok = ok && fields[i].len() > 0;
  endfunction

  // ERR rule "<lo hex>:<hi hex>:<r|w|rw>:<count>" or "...:p<probability>": accesses of that kind
  // in [lo, hi) get ERR, the first count of them or each with the probability (count 0).
  function automatic void parse_err_rule(input string s, output logic [31:0] lo,
                                         output logic [31:0] hi, output bit rd, output bit wr,
                                         output int unsigned count, output real p, output bit ok);
    string a;
    string b;
    string kind;
    string rest;
    bit    ok2;
    rd    = 1'b0;
    wr    = 1'b0;
    count = 0;
    p     = 0.0;
    split_colon(s, a, rest, ok);
    if (ok) lo = hex_value(a, ok);
    split_colon(rest, b, rest, ok2);
    ok = ok && ok2;
    if (ok) hi = hex_value(b, ok);
    split_colon(rest, kind, rest, ok2);
    ok = ok && ok2 && (kind == "r" || kind == "w" || kind == "rw");
    rd = kind != "w";
    wr = kind != "r";
    if (ok && rest[0] == "p") begin
      p  = real_value(rest.substr(1, rest.len() - 1), ok);
      ok = ok && p > 0.0 && p <= 1.0;
    end else if (ok) begin
      count = dec_value(rest, ok);
      ok    = ok && count > 0;
    end
    ok = ok && hi > lo;
  endfunction

  // xorshift32: every BFM keeps its own state, so streams do not depend on process order.
  function automatic int unsigned xorshift32(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned seed_state(int unsigned seed, int unsigned salt);
    int unsigned s;
    s = (seed * 32'h9E37_79B9) ^ (salt * 32'h85EB_CA6B) ^ 32'h2545_F491;
    return (s == 0) ? 32'h1 : s;
  endfunction

endpackage
