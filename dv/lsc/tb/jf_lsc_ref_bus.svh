    // request buffer, store queue and system port register, edge by edge

    longint bus_buffer[$];
    longint bus_queue[$];
    longint bus_port = -1;
    int bus_in_flight = 0;
    bit bus_write_lost = 0;
    bit bus_queue_blocked = 0;
    bit bus_ready = 0;
    longint bus_accepted = -1;
    longint bus_load[longint];

    // A test that deposits a wrong value into a bus flop clears bus_follow, because what the port
    // does between the deposit and FAILED is not specified. The commit checks stay on.
    bit bus_follow = 1;
    longint group_fatal_due[FATAL_W];
    longint request_bad = -1;
    longint request_fatal_due = -1000;

    // what the tests read back
    longint unsigned port_loads_checked = 0;
    longint unsigned ready_checked = 0;
    longint unsigned writes_lost = 0;
    longint unsigned lost_writes_taken = 0;
    longint last_lost_edge = -1000;
    bit lost_edges[longint];
    longint unsigned bus_errors = 0;

    function void bus_path_reset();
      bus_buffer.delete();
      bus_queue.delete();
      bus_port = -1;
      bus_in_flight = 0;
      bus_write_lost = 0;
      bus_queue_blocked = 0;
      bus_ready = 0;
      bus_accepted = -1;
      bus_load.delete();
      lost_edges.delete();
      bus_follow = 1;
      foreach (group_fatal_due[c]) group_fatal_due[c] = -1000;
      request_bad = -1;
      request_fatal_due = -1000;
    endfunction

    function void bus_error(string msg);
      bus_errors++;
      tb_error(msg);
    endfunction

    function string request_text(longint id);
      if (!requests.exists(id)) return $sformatf("request %0d", id);
      return $sformatf("%s 0x%08h (taken from M on %0d)", requests[id].write ? "write" :
                       (requests[id].device ? "device read" : "read"), requests[id].addr,
                       requests[id].t);
    endfunction

    // checked and released by the commit of edge e, or earlier
    function bit cleared(longint id);
      if (!requests.exists(id)) return 0;
      return requests[id].checked_edge >= 0 && requests[id].checked_edge <= e &&
          requests[id].released_edge >= 0 && requests[id].released_edge <= e;
    endfunction

    function bit same_word_queued(longint id);
      foreach (bus_queue[i])
      if (requests.exists(bus_queue[i]) && requests[bus_queue[i]].addr[31:2] == requests[id].addr[31:2])
        return 1;
      return 0;
    endfunction

    // a request that appeared on the system port at [k], or none, against the load predicted on k
    function void bus_port_check(sample_t s, longint k, bit appeared);
      longint expected;
      expected = bus_load.exists(k) ? bus_load[k] : -1;
      bus_load.delete(k);
      if (!bus_follow) return;
      if (!appeared) begin
        if (expected >= 0)
          bus_error($sformatf("system port: %s expected on the port at [%0d], port %s", request_text(
                    expected), k, s.sys_req_valid ? "still holds the request before it" : "empty"));
        return;
      end
      port_loads_checked++;
      if (expected < 0) begin
        bus_error($sformatf("system port: %s 0x%08h at [%0d], the model expected no new request",
                            s.sys_req_write ? "write" : "read", s.sys_req_addr, k));
        return;
      end
      if (!requests.exists(expected)) return;
      if (requests[expected].write != s.sys_req_write || requests[expected].addr != s.sys_req_addr ||
          (s.sys_req_write && requests[expected].wdata != s.sys_req_wdata))
        bus_error($sformatf("system port: %s 0x%08h at [%0d], the model expected %s",
                            s.sys_req_write ? "write" : "read", s.sys_req_addr, k,
                            request_text(expected)));
      else if (requests[expected].issue_edge != k)
        bus_error($sformatf("system port: %s at [%0d] is not the oldest of its kind still waiting",
                            request_text(expected), k));
    endfunction

    // One edge of the bus path, from the state at [e - 1] and the commits and causes of e. The
    // buffer head and the queue head are judged on [e - 1], the port register is free when it
    // was empty or its request is taken on e, and the read limit counts a response of e.
    function void bus_path_edge(sample_t s, bit stop_edge);
      longint head, write_head, load;
      bit port_free, port_empty, response, write_may, read_ready, device_ready, take_write;
      bit head_leaves;
      int queue_before;

      port_empty = bus_port < 0;
      port_free = port_empty || (s.sys_req_valid && s.sys_req_ready);
      if (s.sys_req_valid && s.sys_req_ready) bus_port = -1;
      response = s.sys_rsp_valid && reads_outstanding_before > 0;
      load = -1;
      head_leaves = 0;

      // a parity error at the queue head stops the queue for good, and a passed-over mark stays
      if (queue_fatal_due == e + 1 + (break_kind == "fatal")) begin
        bus_queue_blocked = 1;
        bus_queue.delete();
      end

      queue_before = bus_queue.size();
      write_head = queue_before > 0 ? bus_queue[0] : -1;
      write_may = write_head >= 0 && !bus_queue_blocked && cleared(write_head);

      read_ready = 0;
      device_ready = 0;
      head = bus_buffer.size() > 0 ? bus_buffer[0] : -1;
      if (head >= 0 && requests.exists(head) && !requests[head].write) begin
        if (!requests[head].device)
          read_ready = port_free && !(bus_write_lost && break_kind != "bus") &&
              (bus_in_flight < MAX_READS || response) && !same_word_queued(head);
        else
          device_ready = requests[head].checked_edge >= 0 && requests[head].checked_edge < e &&
              queue_before == 0 && port_empty && reads_outstanding_before == 0;
      end

      // no read leaves on the stop edge
      if (stop_edge) begin
        read_ready   = 0;
        device_ready = 0;
      end

      // A request whose buffer entry fails its parity is found on the edge it would leave, and a
      // device read is found on the edge it waits for nothing but its parity.
      if (head >= 0 && head == request_bad && (read_ready || device_ready ||
                                              (requests[head].write && queue_before < STORE_DEPTH))) begin
        request_fatal_due = e + 1;
        request_bad = -1;
        bus_follow = 0;
        device_ready = 0;

        // a normal read takes the register with the bad parity of its entry, so the port holds
        // it from the system and PORT_PARITY follows one edge later
        if (read_ready) begin
          group_fatal_due[CAUSE_PORT_PARITY] = e + 2;
          port_gated = 1;
          port_lost  = head;
          lose_request(head);
        end
      end

      // a write passed over once takes the next free edge, as read_ready is low while it waits
      take_write = write_may && port_free && !read_ready;
      if (write_may && port_free && read_ready && !bus_write_lost) begin
        writes_lost++;
        last_lost_edge = e;
        lost_edges[e]  = 1;
        bus_write_lost = 1;
      end

      if (take_write) begin
        load = write_head;
        void'(bus_queue.pop_front());
        if (bus_write_lost) lost_writes_taken++;
        bus_write_lost = 0;
      end else if (read_ready) begin
        load = head;
        head_leaves = 1;
      end
      if (device_ready) begin
        head_leaves = 1;
        if (!replay_held || replay_answered) load = head;
      end

      // a write at the buffer head moves into the queue when the queue had room at [e - 1]
      if (head >= 0 && requests.exists(head) && requests[head].write && queue_before < STORE_DEPTH)
      begin
        head_leaves = 1;
        if (bus_queue_blocked) requests[head].dropped = 1;
        else bus_queue.push_back(head);
      end
      if (head_leaves) void'(bus_buffer.pop_front());

      if (load >= 0) begin
        bus_port = load;
        bus_load[e] = load;
        if (!requests[load].write) bus_in_flight++;
      end
      if (verbose)
        tb_note($sformatf("model bus %0d: load %0d, head %0d read %0b device %0b, write %0d may %0b lost %0b, free %0b flight %0d rsp %0b queue %0d",
                          e, load, head, read_ready, device_ready, write_head, write_may,
                          bus_write_lost, port_free, bus_in_flight, response, queue_before));
      if (response && bus_in_flight > 0) bus_in_flight--;

      // the stop drops the buffer and the queue entries not yet checked and released
      if (stop_edge) begin
        longint keep[$];
        keep = bus_buffer.find(id) with (requests.exists(id) && requests[id].write && cleared(id));
        bus_buffer = keep;
        keep = bus_queue.find(id) with (cleared(id));
        bus_queue = keep;
      end else if (bus_accepted >= 0) bus_buffer.push_back(bus_accepted);
      bus_accepted = -1;
      bus_ready = bus_buffer.size() < 2;
    endfunction
