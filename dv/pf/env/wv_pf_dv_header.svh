// integer macros of a C register header
class wv_pf_header;
  longint unsigned values[string];
  string path;

  function bit load(string path);
    int file;
    string line;
    this.path = path;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    while ($fgets(
        line, file
    ) > 0) begin
      string name;
      string literal;
      longint unsigned value;
      if ($sscanf(line, "#define %s %s", name, literal) != 2) continue;
      while (literal.len() > 1 && (literal.getc(
          literal.len() - 1
      ) inside {"u", "U", "l", "L"})) begin
        literal = literal.substr(0, literal.len() - 2);
      end
      if (literal.len() > 2 && (literal.substr(0, 1) == "0x" || literal.substr(0, 1) == "0X")) begin
        if ($sscanf(literal.substr(2, literal.len() - 1), "%h", value) == 1) values[name] = value;
      end else if (literal.len() > 0 && literal.getc(0) inside {["0" : "9"]}) begin
        if ($sscanf(literal, "%d", value) == 1) values[name] = value;
      end
    end
    $fclose(file);
    return 1;
  endfunction

  function bit has(string name);
    return values.exists(name);
  endfunction

  function void expect_value(string name, longint unsigned value);
    check(values.exists(name) && values[name] == value, $sformatf(
          "%s: %s is %s, expected %0h",
          path,
          name,
          values.exists(
              name
          ) ? $sformatf(
              "%0h", values[name]
          ) : "missing",
          value
          ));
  endfunction
endclass
