// Sample strobe timeline

class oui_timeline;

  longint strobe[$];
  longint stream_idx[$];

  function void clear();
    strobe.delete();
    stream_idx.delete();
  endfunction

  function void add(longint cycle, longint stream_n);
    strobe.push_back(cycle);
    stream_idx.push_back(stream_n);
  endfunction

  function longint count();
    return strobe.size();
  endfunction

  // widen a 16-bit set index
  function longint full_index(int idx16);
    longint n;
    longint k;
    n = strobe.size();
    k = (n & ~longint'(16'hffff)) | longint'(idx16 & 16'hffff);
    if (k > n + 32768) k -= 65536;
    else if (k < n - 32768) k += 65536;
    return k;
  endfunction

  // look up a strobe cycle
  function longint cycle_of(longint k);
    if (k < 0 || k >= strobe.size()) return -1;
    return strobe[k];
  endfunction

  // Look up a stream set. An index past the newest set is counted on from that set.
  function longint stream_of(longint k);
    if (k < 0 || strobe.size() == 0) return -1;
    if (k < strobe.size()) return stream_idx[k];
    return stream_idx[strobe.size()-1] + k - (strobe.size() - 1);
  endfunction

endclass
