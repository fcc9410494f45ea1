#!/bin/bash
# Usage: check_pcap.sh FILE [UDP_DPORT]
set -euo pipefail

file=$1
port=${2:-4791}
command -v tshark >/dev/null || { echo "check_pcap: tshark not found"; exit 1; }
[ -s "$file" ] || { echo "check_pcap: $file is missing or empty"; exit 1; }

# The transport header is not RoCE, so the UDP payload on the port is decoded as
# plain data. IPv6 frames carry UDP checksum 0 by design, so expert messages
# are not read and only the fields below decide.
tshark -r "$file" -n -d "udp.port==$port,data" -o ip.check_checksum:TRUE \
  -T fields -E separator='|' -E occurrence=a -E aggregator=';' \
  -e frame.number -e frame.len -e eth.type -e vlan.id -e vlan.etype \
  -e ip.version -e ip.hdr_len -e ip.len -e ip.checksum.status -e ip.flags.mf -e ip.frag_offset -e ip.proto \
  -e ipv6.version -e ipv6.plen -e ipv6.nxt -e udp.dstport -e udp.length -e _ws.malformed |
  awk -F'|' -v port="$port" '
    function first(value) { split(value, parts, ";"); return parts[1] }
    function bad(reason) { printf "frame %s (%s bytes): %s\n", $1, $2, reason; wrong++ }
    {
      frames++
      tags = ($4 == "") ? 0 : split($4, parts, ";")
      l3 = 14 + 4 * tags
      ethertype = (tags == 0) ? first($3) : first($5)
      if ($18 != "") bad("malformed")
      if (tags > 1) bad(tags " VLAN tags")
      if (ethertype == "0x0800") {
        if ($6 != 4 || $7 != 20) bad("IPv4 version " $6 " header length " $7)
        if ($9 != 1) bad("IPv4 header checksum status " $9)
        if ($8 != $2 - l3) bad("IPv4 total length " $8 ", frame holds " $2 - l3)
        if ($10 != "False" || $11 != 0) bad("IPv4 fragment")
        if ($12 != 17) bad("IPv4 protocol " $12)
        ip_payload = $8 - 20
      } else if (ethertype == "0x86dd") {
        if ($13 != 6) bad("IPv6 version " $13)
        if ($14 != $2 - l3 - 40) bad("IPv6 payload length " $14 ", frame holds " $2 - l3 - 40)
        if ($15 != 17) bad("IPv6 next header " $15)
        ip_payload = $14
      } else {
        bad("EtherType " ethertype)
        next
      }
      if ($16 != port) bad("UDP destination port " $16 ", expected " port)
      if ($17 != ip_payload) bad("UDP length " $17 ", IP payload " ip_payload)
    }
    END {
      printf "check_pcap: %d frames, %d findings\n", frames, wrong
      exit (frames == 0 || wrong > 0) ? 1 : 0
    }'
