// Tree consistency check at quiet spells, through the views of the metadata cache and tree engine

class bm_tb_tree_check;
  bm_tb_env env;
  bm_tb_cfg cfg;

  int unsigned runs;
  int unsigned lines_checked;
  int unsigned on_chip_seen;
  int unsigned dirty_seen;
  int unsigned stale_seen;

  // Counter blocks and nodes that a test adds to the candidates, such as the paths of an earlier
  // session
  bit extra[line_t];

  function new(bm_tb_env environment);
    env = environment;
    cfg = env.cfg;
  endfunction

  function bit [63:0] entry_of(line_t line, line_data_t data);
    longint unsigned node;
    int level = cfg.level_of(line, node);
    return bm_crypto_pkg::node_tag_of(
        env.sb.key_mac, line, 4'(level), data
    ) | 64'h8000_0000_0000_0000;
  endfunction

  // Newest version of a metadata line: the copy on chip if there is one, else the memory copy.
  // A line off chip whose parent entry is zero reads as all zero, whatever memory holds, so a
  // copy left in memory by an earlier session is not taken for this session's tree.
  function line_data_t newest(line_t line, output bit on_chip, output bit dirty);
    line_data_t data;
    line_t parent;
    bit parent_evict;
    dirty   = 0;
    on_chip = tree_view.get_line(line, dirty, data);
    if (on_chip) return data;
    dirty = 0;
    if (parent_entry(line, parent, parent_evict) == 0) return '0;
    return env.mem.peek(line);
  endfunction

  // Entry that the newest version of the parent holds for a counter block or node, the root
  // holding the entries of the top level. The zero rule applies up the path.
  function bit [63:0] parent_entry(line_t line, output line_t parent, output bit parent_evict);
    longint unsigned node;
    int level = cfg.level_of(line, node);
    bit on_chip;
    bit dirty;
    line_data_t data;
    parent = '0;
    parent_evict = 0;
    if (level == int'(cfg.depth()) - 1) return tree_view.root_entry(int'(node));
    parent = cfg.tree_line(level + 1, node >> 3);
    parent_evict = tree_view.in_evict(parent);
    data = newest(parent, on_chip, dirty);
    return data[64*(node%8)+:64];
  endfunction

  // Counter blocks and nodes that this session can have changed: the paths of every page written
  // since the enable, and every line the engine wrote back since then, with the test's own lines
  function void candidates(ref bit lines[line_t]);
    longint unsigned node;
    lines.delete();
    foreach (env.sb.meta_changeable[line]) if (cfg.level_of(line, node) >= 0) lines[line] = 1;
    foreach (env.mem.writeback_cycle[line])
    if (env.mem.writeback_cycle[line] >= env.sb.session_start && cfg.level_of(line, node) >= 0)
      lines[line] = 1;
    foreach (extra[line]) if (cfg.level_of(line, node) >= 0) lines[line] = 1;
  endfunction

  // The memory copy of every counter block and node with a non-zero parent entry matches that
  // entry, and a clean copy on chip equals its memory copy, which is all zero under a zero entry. A line that has left the cache after
  // being written back in this session must have a non-zero entry, or its update was lost. No line
  // may sit in the eviction buffer once the memory has been quiet. Lines off chip under a zero
  // entry whose memory copy is not zero are counted as left from before this session.
  function void check(string name);
    bit lines[line_t];
    int unsigned checked = 0;
    int unsigned wrong = 0;
    int unsigned chip = 0;
    int unsigned dirty_count = 0;
    int unsigned stale = 0;
    longint unsigned node;
    string first_wrong = "";
    runs++;
    if (tree_view == null) begin
      env.check(0, {name, ", tree consistent"}, "the tree views of the design are not bound");
      return;
    end
    candidates(lines);
    foreach (lines[line]) begin
      line_t parent;
      bit parent_evict;
      bit on_chip;
      bit dirty;
      bit written;
      bit [63:0] entry = parent_entry(line, parent, parent_evict);
      line_data_t data = newest(line, on_chip, dirty);
      int level = cfg.level_of(line, node);
      string problem = "";
      checked++;
      chip += on_chip;
      dirty_count += dirty;
      written = env.mem.writeback_cycle.exists(line) &&
          env.mem.writeback_cycle[line] >= env.sb.session_start;
      if (tree_view.in_evict(line) || parent_evict)
        problem = "line or parent in the eviction buffer at a quiet spell";
      else if (on_chip && !dirty && data != (entry == 0 ? '0 : env.mem.peek(line)))
        problem = "clean copy on chip differs from the memory copy";
      else if (entry == 0) begin
        if (written && !on_chip) problem = "written back in this session, parent entry still zero";
        if (!on_chip && env.mem.peek(line) != 0) stale++;
      end else if (!entry[63]) problem = "entry has bit 63 clear";
      else if (entry_of(line, env.mem.peek(line)) != entry)
        problem = "entry differs from the memory copy";
      if (problem != "") begin
        wrong++;
        if (wrong <= 8)
          $display(
              "%s: level %0d line %h (on chip %0d dirty %0d), parent %h entry %h: %s",
              name,
              level,
              line,
              on_chip,
              dirty,
              parent,
              entry,
              problem
          );
      end
    end

    // Root entries of top nodes this session never touched stay zero
    for (int k = 0; k < int'(cfg.level_nodes(int'(cfg.depth()) - 1)); k++) begin
      line_t top = cfg.tree_line(int'(cfg.depth()) - 1, 64'(k));
      if (tree_view.root_entry(k) != 0 && !lines.exists(top)) begin
        wrong++;
        $display("%s: root entry %0d is %h, but top node %h was never changed", name, k,
                 tree_view.root_entry(k), top);
      end
    end

    lines_checked += checked;
    on_chip_seen += chip;
    dirty_seen += dirty_count;
    stale_seen += stale;
    env.check(wrong == 0 && checked > 0, {name, ", tree consistent"}, $sformatf(
              "%0d of %0d counter blocks and nodes wrong, %0d on chip, %0d of them dirty, %0d left from before this session",
              wrong,
              checked,
              chip,
              dirty_count,
              stale
              ));
  endfunction

  // Upstream and memory quiet for a stretch, then the check
  task quiet_check(string name);
    env.wait_idle();
    env.wait_engine_quiet();
    check(name);
  endtask
endclass
