"""Host link: credit-keeping request driver and response monitors."""

from collections import deque

from .host_fields import (
    INGRESS_SLOTS,
    LINE_W,
    MASK_W,
    REQ_W,
    RSP_W,
    get_element,
    int_to_line,
    join_elements,
    line_to_int,
    pack_req,
    unpack_rsp,
)

KINDS = ("data", "nodata")


def read_int(handle):
    """Value of a signal, or None when it holds X or Z."""
    try:
        return handle.value.to_unsigned()
    except ValueError:
        return None


def read_element(handle, index, width):
    """Element of a packed port array, or None when that element holds X or Z."""
    value = handle.value
    try:
        return get_element(value.to_unsigned(), index, width)
    except ValueError:
        bits = str(value)
        low = len(bits) - (index + 1) * width
        element = bits[low:low + width]
        try:
            return int(element, 2)
        except ValueError:
            return None


class HostLink:
    """Queues per host, sends a request only with a credit, and takes the
    responses of both channels of every port with optional back-pressure."""

    def __init__(self, dut, num_hosts, num_ports, scoreboard, rng):
        self.dut = dut
        # Handles are looked up once, because a lookup through the top costs
        # about as much as reading the signal
        self.req_valid = dut.host_mc_req_valid_i
        self.req = dut.host_mc_req_i
        self.req_data = dut.host_mc_req_data_i
        self.req_byte_en = dut.host_mc_req_byte_en_i
        self.rsp_data_ready = dut.host_mc_rsp_data_ready_i
        self.rsp_nodata_ready = dut.host_mc_rsp_nodata_ready_i
        self.credit = dut.mc_host_credit_o
        self.rsp_data_valid = dut.mc_host_rsp_data_valid_o
        self.rsp_data = dut.mc_host_rsp_data_o
        self.rsp_data_line = dut.mc_host_rsp_data_line_o
        self.rsp_nodata_valid = dut.mc_host_rsp_nodata_valid_o
        self.rsp_nodata = dut.mc_host_rsp_nodata_o
        self.driven = {}
        self.num_hosts = num_hosts
        self.num_ports = num_ports
        self.scoreboard = scoreboard
        self.rng = rng
        self.queues = [deque() for _ in range(num_hosts)]
        self.credits = [[0] * num_hosts for _ in range(num_ports)]
        self.credit_limit = [INGRESS_SLOTS // num_hosts] * num_hosts
        self.next_tag = [0] * num_hosts
        self.open_tags = [set() for _ in range(num_hosts)]
        self.ready_probability = {(kind, port): 1.0 for kind in KINDS for port in range(num_ports)}
        self.hold = set()
        self.ready_now = {(kind, port): 0 for kind in KINDS for port in range(num_ports)}
        self.waiting = {(kind, port): None for kind in KINDS for port in range(num_ports)}
        self.presented = [None] * num_ports
        self.next_host = [0] * num_ports
        self.starved = 0
        self.progress = 0
        self.sent = 0
        self.credit_log = None
        self.busy_cycles = {(kind, port): 0 for kind in KINDS for port in range(num_ports)}
        self.request_cycles = [0] * num_ports
        scoreboard.listeners.append(self._answered)
        self._drive_idle()

    # Test interface

    def send(self, request):
        self.queues[request.host].append(request)
        return request

    def pending(self):
        return sum(len(queue) for queue in self.queues) + sum(1 for r in self.presented if r)

    def set_backpressure(self, probability, kinds=KINDS, ports=None):
        """probability is the chance that ready is high in a cycle."""
        for kind in kinds:
            for port in range(self.num_ports) if ports is None else ports:
                self.ready_probability[(kind, port)] = probability

    def set_credit_limit(self, host, credits):
        self.credit_limit[host] = max(self.credit_limit[host], credits)

    def reset(self, clear_queues=True):
        if clear_queues:
            for queue in self.queues:
                queue.clear()
        for port in range(self.num_ports):
            self.credits[port] = [0] * self.num_hosts
            self.presented[port] = None
        for tags in self.open_tags:
            tags.clear()
        self.credit_limit = [INGRESS_SLOTS // self.num_hosts] * self.num_hosts
        for key in self.waiting:
            self.waiting[key] = None
        self._drive_idle()

    def _drive_idle(self):
        self.driven.clear()
        for handle in (self.req_valid, self.req, self.req_data, self.req_byte_en,
                       self.rsp_data_ready, self.rsp_nodata_ready):
            self._set(handle, 0)

    def forget_driven(self):
        self.driven.clear()

    def _set(self, handle, value):
        """Write an input only when it changes. Outside reset the link is the
        only driver of these inputs, so the last value written is still in
        place. A test may drive them in reset, so the environment calls
        forget_driven when reset ends."""
        if self.driven.get(handle) != value:
            self.driven[handle] = value
            handle.value = value

    def _answered(self, request):
        self.open_tags[request.host].discard(request.tag)
        self.progress += 1

    def _tag(self, host):
        tags = self.open_tags[host]
        tag = self.next_tag[host]
        while tag in tags:
            tag = (tag + 1) & 0xFFFF
        self.next_tag[host] = (tag + 1) & 0xFFFF
        return tag

    # Stepping

    def drive(self, cycle):
        words = [0] * self.num_ports
        lines = [0] * self.num_ports
        masks = [0] * self.num_ports
        valid = 0
        for port in range(self.num_ports):
            request = self._choose(port, cycle)
            self.presented[port] = request
            if request is None:
                continue
            valid |= 1 << port
            words[port] = pack_req(request.host, request.tag, request.addr, request.opcode,
                                   request.poison)
            lines[port] = line_to_int(request.data)
            masks[port] = request.byte_en
        self._set(self.req_valid, valid)
        if valid:
            self._set(self.req, join_elements(words, REQ_W))
            self._set(self.req_data, join_elements(lines, LINE_W))
            self._set(self.req_byte_en, join_elements(masks, MASK_W))

        ready = {"data": 0, "nodata": 0}
        for (kind, port), probability in self.ready_probability.items():
            if (kind, port) in self.hold:
                bit = 0
            elif probability >= 1.0:
                bit = 1
            else:
                bit = int(self.rng.random() < probability)
            self.ready_now[(kind, port)] = bit
            ready[kind] |= bit << port
        self._set(self.rsp_data_ready, ready["data"])
        self._set(self.rsp_nodata_ready, ready["nodata"])

    def _choose(self, port, cycle):
        """Round robin over the hosts that hold a credit and have a request
        for this port, as the egress arbiter of a switch would pick them."""
        credits = self.credits[port]
        first = self.next_host[port]
        for offset in range(self.num_hosts):
            host = (first + offset) % self.num_hosts
            queue = self.queues[host]
            if not queue:
                continue
            if not credits[host]:
                self.starved += 1
                continue
            request = queue[0]
            if request.port not in (None, port) or request.not_before > cycle:
                continue
            queue.popleft()
            credits[host] -= 1
            if request.tag is None or request.tag in self.open_tags[host]:
                request.tag = self._tag(host)
            self.open_tags[host].add(request.tag)
            self.next_host[port] = (host + 1) % self.num_hosts
            return request
        return None

    def sample(self, cycle, in_reset):
        """Everything that the edge closing this cycle will see."""
        if in_reset:
            self._check_quiet(cycle)
            return

        credit_vector = read_int(self.credit)
        if credit_vector is None:
            self.scoreboard.error(f"cycle {cycle}: mc_host_credit_o holds X or Z")
            credit_vector = 0
        if self.credit_log is not None:
            self.credit_log.append((cycle, credit_vector))
        mask = (1 << self.num_hosts) - 1
        for port in range(self.num_ports):
            bits = credit_vector >> (port * self.num_hosts) & mask
            credits = self.credits[port]
            while bits:
                low = bits & -bits
                host = low.bit_length() - 1
                bits ^= low
                credits[host] += 1
                if credits[host] > self.credit_limit[host]:
                    self.scoreboard.error(
                        f"cycle {cycle}: port {port} gave host {host} credit number "
                        f"{credits[host]}, above HOST_CREDITS {self.credit_limit[host]}")
            if credit_vector >> (port * self.num_hosts) & mask and sum(credits) > INGRESS_SLOTS:
                self.scoreboard.error(f"cycle {cycle}: port {port} handed out {sum(credits)} "
                                      f"credits for {INGRESS_SLOTS} slots")

        for port, request in enumerate(self.presented):
            if request is not None:
                self.request_cycles[port] += 1
                self.sent += 1
                self.progress += 1
                self.scoreboard.accept(request, port, cycle)
                self.presented[port] = None

        self._take("data", self.rsp_data_valid, self.rsp_data, cycle)
        self._take("nodata", self.rsp_nodata_valid, self.rsp_nodata, cycle)

    def _take(self, kind, valid_handle, payload_handle, cycle):
        valids = read_int(valid_handle)
        if valids is None:
            self.scoreboard.error(f"cycle {cycle}: {kind} response valid holds X or Z")
            return
        for port in range(self.num_ports):
            key = (kind, port)
            previous = self.waiting[key]
            if not valids >> port & 1:
                if previous is not None:
                    self.scoreboard.error(f"cycle {cycle}: {kind} response on port {port} "
                                          f"dropped before it was taken ({unpack_rsp(previous[0])})")
                    self.waiting[key] = None
                continue
            word = read_element(payload_handle, port, RSP_W)
            if word is None:
                self.scoreboard.error(f"cycle {cycle}: {kind} response payload on port {port} "
                                      "holds X or Z")
                return
            line = None
            if kind == "data":
                line_word = read_element(self.rsp_data_line, port, LINE_W)
                line = None if line_word is None else int_to_line(line_word)
            if previous is not None and (previous[0] != word or previous[1] != line):
                self.scoreboard.error(f"cycle {cycle}: {kind} response on port {port} changed "
                                      f"while not taken: {unpack_rsp(previous[0])} became "
                                      f"{unpack_rsp(word)}")
            if not self.ready_now[key]:
                if previous is None:
                    self.scoreboard.cover[f"{kind} response held by the link"] += 1
                self.waiting[key] = (word, line)
                continue
            self.waiting[key] = None
            self.busy_cycles[key] += 1
            fields = unpack_rsp(word)
            if kind == "data" and line is None and fields.status == 0:
                self.scoreboard.error(f"cycle {cycle}: read data on port {port} holds X or Z")
            self.scoreboard.response(port, kind, fields, line, cycle)

    def _check_quiet(self, cycle):
        for name, handle in (("mc_host_credit_o", self.credit),
                             ("mc_host_rsp_data_valid_o", self.rsp_data_valid),
                             ("mc_host_rsp_nodata_valid_o", self.rsp_nodata_valid)):
            value = read_int(handle)
            if value is None and cycle > 2:
                self.scoreboard.error(f"cycle {cycle}: {name} holds X or Z in reset")
            elif value:
                self.scoreboard.error(f"cycle {cycle}: {name} is 0x{value:x} in reset")
