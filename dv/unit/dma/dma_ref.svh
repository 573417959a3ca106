// Reference checker for the DMA bench, fed by the load model of dv/model

class dma_ref_source extends tmx_load_model_pkg::tmx_load_source;
  dma_mem mem;

  function new(dma_mem mem);
    this.mem = mem;
  endfunction

  virtual function bit [7:0] read_byte(bit [39:0] address);
    return mem.peek(address);
  endfunction
endclass

// Expected lines and readable beats of one load command
class dma_ref_load;
  bit [511:0] command;
  int kind;
  string text;
  string problem;
  bit [255:0] want[longint];
  longint keys[$];
  bit seen[longint];
  bit beats[bit [33:0]];
endclass

class dma_ref;
  tmx_load_model_pkg::tmx_load_expect model;
  dma_ref_source source;
  int loads;
  int lines_checked;

  function new(tmx_load_model_pkg::tmx_load_expect model, dma_mem mem);
    this.model = model;
    source = new(mem);
  endfunction

  static function longint key(int row, int slice);
    return longint'(row) * 65536 + longint'(slice);
  endfunction

  // Call with the command bits of each load handshake. The lines come from
  // the memory image at that moment, so a test must not change the bytes of
  // a load after its command is taken.
  function dma_ref_load take_command(bit [511:0] command);
    tmx_load_model_pkg::tmx_load_line_t lines[$];
    tmx_load_model_pkg::tmx_load_range_t ranges[$];
    dma_ref_load load = new;
    load.command = command;
    load.kind = model.kind(command);
    load.text = model.describe(command);
    load.problem = model.load_lines(command, source, lines);
    foreach (lines[i]) begin
      longint index = key(lines[i].row, lines[i].slice);
      load.want[index] = lines[i].data;
      load.keys.push_back(index);
    end
    model.read_ranges(command, ranges);
    foreach (ranges[i]) begin
      for (bit [33:0] beat = ranges[i].first[39:6]; beat <= ranges[i].last[39:6]; beat++)
      load.beats[beat] = 1'b1;
    end
    loads++;
    return load;
  endfunction

  // Scratchpad lines (row, slice), scale store lines (group, slice), prior C
  // lines (row, line) and parameter records (column, 0). Returns the error
  // text, or an empty string for a right line.
  function string check_line(dma_ref_load load, int row, int slice, bit [255:0] data);
    longint index = key(row, slice);
    if (load == null)
      return $sformatf("row %0d slice %0d with no load in the reference", row, slice);
    if (load.problem != "")
      return $sformatf("reference rejects the load (%s): %s", load.problem, load.text);
    if (!load.want.exists(index))
      return $sformatf("row %0d slice %0d is no line of the load (%s)", row, slice, load.text);
    if (load.seen.exists(index))
      return $sformatf("row %0d slice %0d written twice (%s)", row, slice, load.text);
    load.seen[index] = 1'b1;
    lines_checked++;
    if (data != load.want[index])
      return $sformatf(
          "row %0d slice %0d: got %h, reference %h (%s)",
          row,
          slice,
          data,
          load.want[index],
          load.text
      );
    return "";
  endfunction

  // First line of rows first to last that has not been written, or empty
  function string missing_rows(dma_ref_load load, int first, int last);
    if (load == null) return "no load in the reference";
    if (load.problem != "") return $sformatf("reference rejects the load (%s)", load.problem);
    foreach (load.keys[i]) begin
      int row = int'(load.keys[i] / 65536);
      if (row >= first && row <= last && !load.seen.exists(load.keys[i]))
        return $sformatf(
            "row %0d slice %0d not written (%s)", row, int'(load.keys[i] % 65536), load.text
        );
    end
    return "";
  endfunction

  function string missing(dma_ref_load load);
    return missing_rows(load, 0, 32'h7FFF_FFFF);
  endfunction

  // A read beat must hold a byte that the load may read
  function bit beat_allowed(dma_ref_load load, bit [39:0] beat);
    return load != null && load.beats.exists(beat[39:6]);
  endfunction
endclass
