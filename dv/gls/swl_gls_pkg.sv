// Filter backdoor of the netlist testbench
package swl_gls_pkg;

  // Last word posted by the testbench, picked up by the filter bank macros
  int unsigned load_bank;
  int unsigned load_word;
  logic [63:0] load_data;
  int unsigned load_count = 0;

  function automatic void post(int unsigned bank, int unsigned word, logic [63:0] data);
    load_bank = bank;
    load_word = word;
    load_data = data;
    load_count = load_count + 1;
  endfunction

  // Number in brackets after key in an instance path, or -1
  function automatic int index_after(string path, string key);
    int value;
    int start;
    start = -1;
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        start = i + key.len();
        break;
      end
    end
    if (start < 0) return -1;
    value = 0;
    for (int i = start; i < path.len() && path.getc(i) != "]"; i++) begin
      value = value * 10 + (path.getc(i) - "0");
    end
    return value;
  endfunction

endpackage
