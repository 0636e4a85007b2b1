// Store events of the cut-frame tests

typedef struct {
  longint unsigned cycle;
  bs_pkg::bs_tok_t tok;
} bs_tb_store_token_t;

// A new frame base or a closure in the frame table of one scale
typedef struct {
  longint unsigned cycle;
  int scale;
  int tag;
  int value;
} bs_tb_table_change_t;

typedef struct {
  bs_pkg::bs_point_t point;
  longint unsigned dispatch_cycle;
  longint unsigned abort_cycle;
} bs_tb_abort_t;

// What bs_tb_store_probe.sv sees, kept in class statics because the probes are modules
class bs_tb_store_log;
  static bit attached[string];
  static bs_tb_store_token_t tokens[4][$];
  static bs_tb_table_change_t bases[4][$];
  static bs_tb_table_change_t closures[4][$];
  static bs_pkg::bs_point_t slot_point[4][4];
  static longint unsigned slot_cycle[4][4];
  static bs_tb_abort_t aborts[$];

  static function void attach(string name, int index);
    attached[$sformatf("%s[%0d]", name, index)] = 1'b1;
  endfunction

  static function bit has(string name, int index);
    return attached.exists($sformatf("%s[%0d]", name, index));
  endfunction

  static function void clear();
    foreach (tokens[k]) begin
      tokens[k].delete();
      bases[k].delete();
      closures[k].delete();
    end
    aborts.delete();
  endfunction

  static function void on_token(int stream, longint unsigned cycle, bs_pkg::bs_tok_t tok);
    bs_tb_store_token_t item;
    item.cycle = cycle;
    item.tok = tok;
    tokens[stream].push_back(item);
  endfunction

  static function void on_fbase(int stream, longint unsigned cycle, int scale, int tag, int value);
    bs_tb_table_change_t item;
    item.cycle = cycle;
    item.scale = scale;
    item.tag = tag;
    item.value = value;
    bases[stream].push_back(item);
  endfunction

  static function void on_close(int stream, longint unsigned cycle, int scale, int tag, int value);
    bs_tb_table_change_t item;
    item.cycle = cycle;
    item.scale = scale;
    item.tag = tag;
    item.value = value;
    closures[stream].push_back(item);
  endfunction

  static function void on_dispatch(int engine, longint unsigned cycle, int slot,
                                   bs_pkg::bs_point_t point);
    slot_point[engine][slot] = point;
    slot_cycle[engine][slot] = cycle;
  endfunction

  static function void on_abort(int engine, longint unsigned cycle, int slot);
    bs_tb_abort_t item;
    item.point = slot_point[engine][slot];
    item.dispatch_cycle = slot_cycle[engine][slot];
    item.abort_cycle = cycle;
    aborts.push_back(item);
  endfunction
endclass

// Shared by the test and the cameras of the other streams
class bs_tb_run_flag;
  bit running = 1'b1;
  int stopped = 0;
endclass
