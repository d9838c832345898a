// one C expression over integer literals, parameters and other macros
class wv_expression;
  string tokens[$];
  int position;
  string names[$];
  longint values[$];
  wv_header header;
  bit failed;

  function new(wv_header header, string text, string names[$], longint values[$]);
    this.header = header;
    this.names  = names;
    this.values = values;
    tokenize(text);
    position = 0;
    failed   = 0;
  endfunction

  static function bit is_digit(byte ch);
    return ch >= "0" && ch <= "9";
  endfunction

  static function bit is_word(byte ch);
    return is_digit(ch) || (ch >= "a" && ch <= "z") || (ch >= "A" && ch <= "Z") || ch == "_";
  endfunction

  function void tokenize(string text);
    int i = 0;
    while (i < text.len()) begin
      byte ch = text.getc(i);
      if (ch == " " || ch == "\t" || ch == 8'd13 || ch == 8'd10) begin
        i++;
      end else if (is_word(ch)) begin
        int k = i;
        while (k < text.len() && is_word(text.getc(k))) k++;
        tokens.push_back(text.substr(i, k - 1));
        i = k;
      end else if ((ch == "<" || ch == ">") && i + 1 < text.len() && text.getc(i + 1) == ch) begin
        tokens.push_back(text.substr(i, i + 1));
        i += 2;
      end else begin
        tokens.push_back(text.substr(i, i));
        i++;
      end
    end
  endfunction

  function string peek();
    return position < tokens.size() ? tokens[position] : "";
  endfunction

  function string take();
    string token = peek();
    position++;
    return token;
  endfunction

  function void expect_token(string token);
    if (take() != token) failed = 1;
  endfunction

  static function bit is_type(string word);
    return word == "uint32_t" || word == "uint16_t" || word == "uint8_t" || word == "int32_t" ||
        word == "unsigned" || word == "int" || word == "long" || word == "uintptr_t" ||
        word == "size_t";
  endfunction

  function longint literal(string token);
    string  digits = token;
    longint value = 0;
    while (digits.len() > 1 && (digits.getc(
        digits.len() - 1
    ) == "u" || digits.getc(
        digits.len() - 1
    ) == "U" || digits.getc(
        digits.len() - 1
    ) == "l" || digits.getc(
        digits.len() - 1
    ) == "L")) begin
      digits = digits.substr(0, digits.len() - 2);
    end
    if (digits.len() > 2 && (digits.substr(0, 1) == "0x" || digits.substr(0, 1) == "0X")) begin
      digits = digits.substr(2, digits.len() - 1);
      for (int i = 0; i < digits.len(); i++) begin
        byte ch = digits.getc(i);
        int  nibble;
        if (ch >= "0" && ch <= "9") nibble = ch - "0";
        else if (ch >= "a" && ch <= "f") nibble = ch - "a" + 10;
        else if (ch >= "A" && ch <= "F") nibble = ch - "A" + 10;
        else begin
          failed = 1;
          nibble = 0;
        end
        value = value * 16 + nibble;
      end
    end else begin
      bit octal = digits.len() > 1 && digits.getc(0) == "0";
      for (int i = 0; i < digits.len(); i++) begin
        byte ch = digits.getc(i);
        if (!is_digit(ch)) failed = 1;
        value = value * (octal ? 8 : 10) + (ch - "0");
      end
    end
    return value;
  endfunction

  function longint primary();
    string token = take();
    if (token == "(") begin
      longint value;
      if (is_type(peek())) begin
        while (is_type(peek())) void'(take());
        expect_token(")");
        return unary();
      end
      value = expr_or();
      expect_token(")");
      return value;
    end
    if (token.len() > 0 && is_digit(token.getc(0))) return literal(token);
    if (token.len() > 0 && is_word(token.getc(0))) begin
      longint arguments[$];
      foreach (names[i]) if (names[i] == token) return values[i];
      if (peek() == "(") begin
        void'(take());
        if (peek() != ")") begin
          arguments.push_back(expr_or());
          while (peek() == ",") begin
            void'(take());
            arguments.push_back(expr_or());
          end
        end
        expect_token(")");
      end
      return header.evaluate(token, arguments);
    end
    failed = 1;
    return 0;
  endfunction

  function longint unary();
    if (peek() == "-") begin
      void'(take());
      return -unary();
    end
    if (peek() == "+") begin
      void'(take());
      return unary();
    end
    if (peek() == "~") begin
      void'(take());
      return ~unary();
    end
    return primary();
  endfunction

  function longint product();
    longint value = unary();
    while (peek() == "*" || peek() == "/" || peek() == "%") begin
      string  operator = take();
      longint other = unary();
      if (operator == "*") value = value * other;
      else if (other == 0) failed = 1;
      else if (operator == "/") value = value / other;
      else value = value % other;
    end
    return value;
  endfunction

  function longint sum();
    longint value = product();
    while (peek() == "+" || peek() == "-") begin
      string  operator = take();
      longint other = product();
      value = operator == "+" ? value + other : value - other;
    end
    return value;
  endfunction

  function longint shift();
    longint value = sum();
    while (peek() == "<<" || peek() == ">>") begin
      string  operator = take();
      longint other = sum();
      value = operator == "<<" ? value << other : value >> other;
    end
    return value;
  endfunction

  function longint expr_and();
    longint value = shift();
    while (peek() == "&") begin
      void'(take());
      value = value & shift();
    end
    return value;
  endfunction

  function longint expr_xor();
    longint value = expr_and();
    while (peek() == "^") begin
      void'(take());
      value = value ^ expr_and();
    end
    return value;
  endfunction

  function longint expr_or();
    longint value = expr_xor();
    while (peek() == "|") begin
      void'(take());
      value = value | expr_xor();
    end
    return value;
  endfunction

  function longint evaluate(output bit ok);
    longint value = expr_or();
    ok = !failed && position == tokens.size();
    return value;
  endfunction
endclass

// register addresses as the C header gives them
class wv_header;
  string bodies[string];
  string parameters[string];
  bit function_like[string];
  string path;
  int depth;

  function bit load(string file_path);
    int fd;
    string line;
    string text;
    bit in_comment = 0;
    path = file_path;
    fd   = $fopen(file_path, "r");
    if (fd == 0) begin
      check(0, $sformatf("register header %s cannot be opened", file_path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      string clean = "";
      int i = 0;
      while (i < line.len()) begin
        if (in_comment) begin
          if (i + 1 < line.len() && line.substr(i, i + 1) == "*/") begin
            in_comment = 0;
            i += 2;
          end else i++;
        end else if (i + 1 < line.len() && line.substr(i, i + 1) == "/*") begin
          in_comment = 1;
          i += 2;
        end else if (i + 1 < line.len() && line.substr(i, i + 1) == "//") begin
          break;
        end else begin
          byte ch = line.getc(i);
          if (ch != 8'd10 && ch != 8'd13) clean = {clean, line.substr(i, i)};
          i++;
        end
      end
      text = {text, clean};
      if (text.len() > 0 && text.getc(text.len() - 1) == "\\") begin
        text = {text.substr(0, text.len() - 2), " "};
        continue;
      end
      add_line(text);
      text = "";
    end
    $fclose(fd);
    return 1;
  endfunction

  function void add_line(string text);
    int i = 0;
    int k;
    string name;
    while (i < text.len() && (text.getc(i) == " " || text.getc(i) == "\t")) i++;
    if (i + 7 > text.len() || text.substr(i, i + 6) != "#define") return;
    i += 7;
    while (i < text.len() && (text.getc(i) == " " || text.getc(i) == "\t")) i++;
    k = i;
    while (k < text.len() && wv_expression::is_word(text.getc(k))) k++;
    if (k == i) return;
    name = text.substr(i, k - 1);
    if (k < text.len() && text.getc(k) == "(") begin
      int close = k;
      while (close < text.len() && text.getc(close) != ")") close++;
      parameters[name] = text.substr(k + 1, close - 1);
      function_like[name] = 1;
      bodies[name] = close + 1 < text.len() ? text.substr(close + 1, text.len() - 1) : "";
    end else begin
      function_like[name] = 0;
      bodies[name] = k < text.len() ? text.substr(k, text.len() - 1) : "";
    end
  endfunction

  function bit has(string name);
    return bodies.exists(name);
  endfunction

  function longint evaluate(string name, longint arguments[$]);
    string names[$];
    wv_expression expression;
    longint value;
    bit ok;
    if (!bodies.exists(name)) begin
      check(0, $sformatf("register header %s has no macro %s", path, name));
      return 0;
    end
    if (function_like[name]) begin
      string list = parameters[name];
      int start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list.getc(i) == ",") begin
          string item = "";
          for (int k = start; k < i; k++) begin
            if (list.getc(k) != " " && list.getc(k) != "\t") item = {item, list.substr(k, k)};
          end
          if (item.len() > 0) names.push_back(item);
          start = i + 1;
        end
      end
    end
    if (names.size() != arguments.size()) begin
      check(
          0, $sformatf(
          "register header: %s takes %0d arguments, %0d given", name, names.size(), arguments.size()
          ));
      return 0;
    end
    depth++;
    if (depth > 16) begin
      check(0, $sformatf("register header: %s expands too deeply", name));
      depth--;
      return 0;
    end
    expression = new(this, bodies[name], names, arguments);
    value = expression.evaluate(ok);
    depth--;
    if (!ok) check(0, $sformatf("register header: cannot evaluate %s = %s", name, bodies[name]));
    return value;
  endfunction

  function bit [15:0] address(string name, int first = -1, int second = -1);
    longint arguments[$];
    longint value;
    if (first >= 0) arguments.push_back(first);
    if (second >= 0) arguments.push_back(second);
    value = evaluate({"WV_", name}, arguments);
    return 16'(value);
  endfunction
endclass

// register map, kept apart from the C header
function automatic int spec_address(string name, int first = 0, int second = 0);
  case (name)
    "ID": return 'h0000;
    "BUILD": return 'h0004;
    "CTRL": return 'h0008;
    "STATUS": return 'h000C;
    "TX_LANE_ID": return 'h0010;
    "JET_THR": return 'h0020;
    "EG_THR": return 'h0024;
    "EM_CUT": return 'h0028;
    "ISO_THR": return 'h002C;
    "HT_THR": return 'h0030;
    "FRAMES_SENT": return 'h0040;
    "ADOPTIONS": return 'h0044;
    "STRETCHES": return 'h0048;
    "SPY_CTRL": return 'h0050;
    "CRC_ERR": return 'h0100 + 16 * first;
    "FRAMING_ERR": return 'h0104 + 16 * first;
    "SLIP": return 'h0108 + 16 * first;
    "SKEW_ERR": return 'h010C + 16 * first;
    "COEF_A": return 'h1000 + 256 * second + 16 * first;
    "COEF_B": return 'h1004 + 256 * second + 16 * first;
    "PEDESTAL": return 'h1008 + 256 * second + 16 * first;
    "SPY_LO": return 'h2000 + 16 * first;
    "SPY_HI": return 'h2004 + 16 * first;
    "SPY_SB": return 'h2008 + 16 * first;
    default: return -1;
  endcase
endfunction
