// Shared helpers of the top-level testbench

package tb_pkg;

  // $sscanf gives up on a line with fewer fields than its format, so lines
  // with optional fields are split into words first.
  function automatic void split_words(input string text, output string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == "\r") begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (word != "") words.push_back(word);
  endfunction

  function automatic logic [127:0] hex_value(string word);
    logic [127:0] value = '0;
    void'($sscanf(word, "%h", value));
    return value;
  endfunction

  function automatic longint unsigned decimal_value(string word);
    longint unsigned value = 0;
    void'($sscanf(word, "%d", value));
    return value;
  endfunction

  // Lines are held with byte 0 in bits 7:0, as on the AXI data bus, and
  // written in files with byte 0 first.
  function automatic logic [127:0] swap_bytes(logic [127:0] value);
    logic [127:0] swapped;
    for (int i = 0; i < 16; i++) swapped[8*i+:8] = value[127-8*i-:8];
    return swapped;
  endfunction

endpackage
