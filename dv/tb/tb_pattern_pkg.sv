// Boot fault patterns from the region tables

package tb_pattern_pkg;
  import bk_pkg::*;

  localparam int unsigned MAX_PATTERNS = 64;
  localparam int unsigned MAX_TILES = MAX_COLS * MAX_ROWS;
  localparam int unsigned NAME_CHARS = 32;

  // Fields of a status.hex word
  localparam int unsigned STATUS_HARVEST = 0;
  localparam int unsigned STATUS_RETIRE = 1;
  localparam int unsigned STATUS_ENABLED = 4;
  localparam int unsigned STATUS_SACRIFICED = 7;
  localparam int unsigned STATUS_W = 24;
  localparam logic [3:0] STATUS_MARK = 4'hF;

  typedef struct {
    string       name;
    int unsigned cols;
    int unsigned rows;
    bit          harvest[MAX_TILES];
    bit          retire[MAX_TILES];
    bit          enabled[MAX_TILES];
    bit          sacrificed[MAX_TILES];
    int unsigned enabled_count;
    real         bisection;
    real         channel_load;
  } fault_pattern_t;

  logic [31:0] summary_mem[4];
  logic [8*NAME_CHARS-1:0] name_mem[MAX_PATTERNS];
  logic [STATUS_W-1:0] status_mem[MAX_PATTERNS*MAX_TILES];

  function automatic string name_of(logic [8*NAME_CHARS-1:0] word);
    string text;
    text = "";
    for (int position = NAME_CHARS - 1; position >= 0; position--) begin
      if (word[8*position+:8] != 8'h00) text = {text, string'(word[8*position+:8])};
    end
    return text;
  endfunction

  // Read one named pattern of the tables in folder; return an error text, empty when found
  function automatic string load(string folder, string name, int unsigned cols, int unsigned rows,
                                 output fault_pattern_t pattern);
    int unsigned count;
    int          found;
    int          file;
    int unsigned tiles;
    tiles                 = cols * rows;
    pattern.name          = name;
    pattern.cols          = cols;
    pattern.rows          = rows;
    pattern.enabled_count = 0;
    pattern.bisection     = -1.0;
    pattern.channel_load  = -1.0;

    // Check the summary
    foreach (summary_mem[index]) summary_mem[index] = '1;
    $readmemh({folder, "/summary.hex"}, summary_mem);
    if (summary_mem[1] != cols || summary_mem[2] != rows) begin
      return $sformatf(
          "region tables in %s are for %0dx%0d, the mesh is %0dx%0d",
          folder,
          summary_mem[1],
          summary_mem[2],
          cols,
          rows
      );
    end
    count = summary_mem[0];
    if (count == 0 || count > MAX_PATTERNS) begin
      return $sformatf("region tables in %s hold %0d patterns", folder, count);
    end

    // Find the name
    foreach (name_mem[index]) name_mem[index] = '1;
    $readmemh({folder, "/names.hex"}, name_mem, 0, count - 1);
    found = -1;
    for (int unsigned index = 0; index < count; index++) begin
      if (name_of(name_mem[index]) == name) found = index;
    end
    if (found < 0) return $sformatf("no pattern %s in %s/names.hex", name, folder);

    // Take the fault inputs and the expected status of every tile
    for (int unsigned index = 0; index < count * tiles; index++) status_mem[index] = '1;
    $readmemh({folder, "/status.hex"}, status_mem, 0, count * tiles - 1);
    for (int unsigned tile = 0; tile < tiles; tile++) begin
      logic [STATUS_W-1:0] word;
      word = status_mem[found*tiles+tile];
      if (word[STATUS_W-1-:4] == STATUS_MARK) return $sformatf("status of tile %0d missing", tile);
      pattern.harvest[tile]    = word[STATUS_HARVEST];
      pattern.retire[tile]     = word[STATUS_RETIRE];
      pattern.enabled[tile]    = word[STATUS_ENABLED];
      pattern.sacrificed[tile] = word[STATUS_SACRIFICED];
      pattern.enabled_count += word[STATUS_ENABLED];
    end

    // Take the model's bounds
    file = $fopen({folder, "/bounds.txt"}, "r");
    if (file != 0) begin
      string       line_name;
      int unsigned enabled;
      real         bisection;
      real         channel_load;
      while ($fscanf(
          file, "%s %d %f %f", line_name, enabled, bisection, channel_load
      ) == 4) begin
        if (line_name == name) begin
          if (enabled != pattern.enabled_count) begin
            $fclose(file);
            return $sformatf(
                "bounds.txt gives %0d enabled tiles, status.hex %0d", enabled, pattern.enabled_count
            );
          end
          pattern.bisection    = bisection;
          pattern.channel_load = channel_load;
        end
      end
      $fclose(file);
    end
    return "";
  endfunction

  // Patterns that the model refuses to form, with the status that the interface
  // specification gives for them
  function automatic bit is_fixed(string name);
    return name == "all-disabled";
  endfunction

  function automatic string fixed(string name, int unsigned cols, int unsigned rows,
                                  output fault_pattern_t pattern);
    pattern.name          = name;
    pattern.cols          = cols;
    pattern.rows          = rows;
    pattern.enabled_count = 0;
    pattern.bisection     = -1.0;
    pattern.channel_load  = -1.0;
    for (int unsigned tile = 0; tile < MAX_TILES; tile++) begin
      pattern.harvest[tile]    = 1'b0;
      pattern.retire[tile]     = 1'b0;
      pattern.enabled[tile]    = 1'b0;
      pattern.sacrificed[tile] = 1'b0;
    end

    // Fuse one diagonal tile of a 2x2 mesh and hold the other in retirement
    if (name == "all-disabled") begin
      if (cols != 2 || rows != 2) return $sformatf("pattern %s needs a 2x2 mesh", name);
      pattern.harvest[0] = 1'b1;
      pattern.retire[3]  = 1'b1;
      return "";
    end
    return $sformatf("no fixed pattern %s", name);
  endfunction

  // Print the mesh, north row first: X faulty, s sacrificed, x absorbed, . enabled
  function automatic void print_map(fault_pattern_t pattern);
    for (int y = int'(pattern.rows) - 1; y >= 0; y--) begin
      string line;
      line = $sformatf("  %2d ", y);
      for (int unsigned x = 0; x < pattern.cols; x++) begin
        int unsigned tile;
        tile = y * pattern.cols + x;
        if (pattern.harvest[tile] || pattern.retire[tile]) line = {line, " X"};
        else if (pattern.sacrificed[tile]) line = {line, " s"};
        else if (!pattern.enabled[tile]) line = {line, " x"};
        else line = {line, " ."};
      end
      $display("%s", line);
    end
  endfunction

endpackage
