package gdv_case_pkg;

  // words of a line up to its comment
  function automatic void split_words(input string text, ref string words[$]);
    int first;
    words.delete();
    first = -1;
    for (int i = 0; i <= text.len(); i++) begin
      byte c;
      bit  comment;
      c       = (i < text.len()) ? text.getc(i) : 8'h0a;
      comment = c == "#";
      if (comment || (c == " ") || (c == "\t") || (c == "\n") || (c == "\r")) begin
        if (first >= 0) begin
          words.push_back(text.substr(first, i - 1));
        end
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
      if (comment) begin
        break;
      end
    end
  endfunction

  // decimal, or lower-case hex after 0x
  function automatic bit parse_number(input string text, output int value);
    bit hex;
    int first;
    value = 0;
    hex   = (text.len() > 2) && (text.substr(0, 1) == "0x");
    first = hex ? 2 : 0;
    if ((text.len() == first) || (text.len() - first > (hex ? 8 : 9))) begin
      return 1'b0;
    end
    for (int i = first; i < text.len(); i++) begin
      byte c;
      c = text.getc(i);
      if (!(((c >= "0") && (c <= "9")) || (hex && (c >= "a") && (c <= "f")))) begin
        return 1'b0;
      end
    end
    value = hex ? int'(text.substr(2, text.len() - 1).atohex()) : text.atoi();
    return value >= 0;
  endfunction

  // lines of a case file, each with its file:line place
  function automatic bit read_case(input string path, ref string lines[$], ref string places[$]);
    string text;
    int    fd;
    int    line;
    lines.delete();
    places.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return 1'b0;
    end
    line = 0;
    while ($fgets(text, fd) > 0) begin
      line++;
      if (text.getc(text.len() - 1) == "\n") begin
        text = text.substr(0, text.len() - 2);
      end
      lines.push_back(text);
      places.push_back($sformatf("%s:%0d", path, line));
    end
    $fclose(fd);
    return 1'b1;
  endfunction

endpackage
