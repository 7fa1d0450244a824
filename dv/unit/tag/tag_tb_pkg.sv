// Tag engine testbench classes
package tag_tb_pkg;
  import alp_pkg::*;
  import alp_ref_pkg::*;

  // Expected fill once the change of an operation is in memory
  // Operations are numbered from 1 without wrapping.
  typedef struct {
    int label;
    fill_t fill;
  } version_t;

  // Operation as the controller model ran it
  class tag_op;
    inv_t op;
    int number;
    longint unsigned first_at;
    longint unsigned ack_at;
    bit acked;
  endclass

  // One walk result from its presentation to its fill
  class tag_item;
    int id;
    walk_rsp_t sent;
    int epoch_in;
    bit accepted;
    longint unsigned accepted_at;
    int done_in;
    bit stale_in;
    bit bypass;
    bit visible;
    longint unsigned visible_at;
    walk_rsp_t seen;
    int reads_before;
    version_t versions[$];
  endclass

  // Fence overlap of a translation in transit
  // The same 1 GiB region of the request address with a matching ASID, or
  // any V = 1 item of the VMID for HFENCE.GVMA. A tag-policy operation never
  // makes a walk result stale on arrival, because the engine reads the
  // attributes after it.
  function automatic bit fence_hits(inv_t op, walk_rsp_t item);
    entry_t entry = item.fill.entry;
    bit same_region = !op.addr_valid || op.vpn[VpnWidth-1:18] == item.vpn[VpnWidth-1:18];
    bit asid_ok = !op.asid_valid || entry.global_page || entry.asid == op.asid;
    bit vmid_ok = !op.vmid_valid || entry.vmid == op.vmid;
    case (op.op)
      INV_SFENCE_VMA: return entry.regime == REGIME_SINGLE && asid_ok && same_region;
      INV_HFENCE_VVMA: return entry.regime == REGIME_TWO && vmid_ok && asid_ok && same_region;
      INV_HFENCE_GVMA: return entry.regime inside {REGIME_TWO, REGIME_GONLY} && vmid_ok;
      default: return 1'b0;
    endcase
  endfunction

  // Host-physical overlap of a joined fill with a tag-policy range
  function automatic bit range_hits(inv_t op, fill_t fill);
    longint unsigned pages = alp_size_pages(fill.entry.size);
    ppn_t first = fill.entry.ppn & ~ppn_t'(pages - 1);
    ppn_t last = first + ppn_t'(pages - 1);
    return op.op == INV_TAG_POLICY && first <= op.hpa_last && last >= op.hpa_first;
  endfunction

  // Epochs an item may leave with
  // The receipt check either keeps the item's own epoch (stale) or stamps
  // the engine's count. Each operation acknowledged while the item is held
  // moves an item one behind to the operation's number unless it overlaps.
  // A tag-policy range that overlaps a context's page may leave it either
  // way, because a context reads again but a finished item does not.
  function automatic void possible_epochs(tag_item item, tag_op ops[$], ref int result[$]);
    int next[$];
    result.delete();
    result.push_back(item.stale_in ? item.epoch_in : item.done_in);
    foreach (ops[index]) begin
      tag_op op = ops[index];
      if (!op.acked || op.ack_at <= item.accepted_at || op.ack_at >= item.visible_at) continue;
      next.delete();
      foreach (result[choice]) begin
        int value = result[choice];
        if (value != op.number - 1) begin
          next.push_back(value);
        end else if (op.op.op != INV_TAG_POLICY) begin
          next.push_back(fence_hits(op.op, item.sent) ? value : op.number);
        end else if (!range_hits(op.op, item.seen.fill)) begin
          next.push_back(op.number);
        end else begin
          next.push_back(value);
          if (!item.bypass) next.push_back(op.number);
        end
      end
      result = next.unique();
    end
  endfunction

  // Fill fields compared, the epoch is checked on its own
  function automatic bit same_content(fill_t expected, fill_t actual);
    expected.epoch = '0;
    actual.epoch   = '0;
    return expected == actual;
  endfunction

  function automatic string attr_string(tag_attr_t attr);
    return $sformatf("mode %0d granule %0d storage %0b", attr.mode, attr.granule, attr.storage);
  endfunction

endpackage
