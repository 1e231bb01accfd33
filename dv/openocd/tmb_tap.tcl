set tmb_sync 0x7e4db15a
set tmb_idcode 0x07b51001

# REPORTING
proc tmb_fail {message} {
  echo "tmb error: $message"
  shutdown error
  return -code error $message
}

proc tmb_words {words} {
  set text {}
  foreach word $words {
    lappend text [format %08x $word]
  }
  return [join $text " "]
}

# Reflected CRC-32 of 32-bit words taken least significant bit first, as zlib's crc32 of their
# little-endian bytes
proc tmb_crc32 {words} {
  set crc 0xffffffff
  foreach word $words {
    set crc [expr {$crc ^ ($word & 0xffffffff)}]
    for {set bit 0} {$bit < 32} {incr bit} {
      if {$crc & 1} {
        set crc [expr {($crc >> 1) ^ 0xedb88320}]
      } else {
        set crc [expr {$crc >> 1}]
      }
    }
  }
  return [expr {$crc ^ 0xffffffff}]
}

# IDCODE AND BYPASS
proc tmb_check_idcode {} {
  global tmb_idcode
  irscan tmb.tap 0x2
  set id [expr 0x[drscan tmb.tap 32 0]]
  if {$id != $tmb_idcode} {
    tmb_fail "IDCODE [format 0x%08x $id], expected [format 0x%08x $tmb_idcode]"
  }
  echo "tmb idcode ok [format 0x%08x $id]"
}

proc tmb_check_bypass {} {
  set pattern 0x9d3b
  foreach code {0xf 0x0 0x3} {
    irscan tmb.tap $code
    set out [expr 0x[drscan tmb.tap 16 $pattern]]
    set expected [expr {($pattern << 1) & 0xffff}]
    if {$out != $expected} {
      tmb_fail "BYPASS under IR $code gave [format 0x%04x $out], expected [format 0x%04x $expected]"
    }
  }
  irscan tmb.tap 0x2
  echo "tmb bypass ok"
}

# PACKET REGISTER
# One scan: bit 0 in_ready and bit 1 out_valid come back, bit 1 in_valid and bits 33:2 go in
proc tmb_scan {in_valid word} {
  set fields [drscan tmb.tap 2 [expr {$in_valid << 1}] 32 [format 0x%08x $word]]
  set flags [expr 0x[lindex $fields 0]]
  set data [expr 0x[lindex $fields 1]]
  return [list [expr {$flags & 1}] [expr {($flags >> 1) & 1}] $data]
}

# Words of a packet, known once its command word is in
proc tmb_needed {received} {
  if {[llength $received] < 3} {
    return 3
  }
  return [expr {4 + (([lindex $received 2] >> 15) & 0x1ff)}]
}

# Sends one header-only request and checks its response
proc tmb_exchange {opcode dest seq length} {
  global tmb_sync
  irscan tmb.tap 0x8

  set route [expr {($dest & 0x1f) << 26}]
  set command [expr {(($opcode & 0xff) << 24) | (($seq & 0xff) << 7)}]
  set request [list $tmb_sync $route $command [tmb_crc32 [list $route $command]]]
  echo "tmb request: [tmb_words $request]"

  # Send, repeating a word until a scan reserves a slot for it
  set received {}
  foreach word $request {
    set tries 0
    while {1} {
      lassign [tmb_scan 1 $word] ready valid data
      if {$valid} {
        lappend received $data
      }
      if {$ready} {
        break
      }
      incr tries
      if {$tries > 2000} {
        tmb_fail "PACKET refused [format 0x%08x $word] $tries times"
      }
    }
  }

  # Fetch the response with idle scans
  set tries 0
  while {[llength $received] < [tmb_needed $received]} {
    lassign [tmb_scan 0 0] ready valid data
    if {$valid} {
      lappend received $data
    }
    incr tries
    if {$tries > 5000} {
      tmb_fail "response incomplete: [tmb_words $received]"
    }
  }
  echo "tmb response: [tmb_words $received]"

  # Check it
  set reply [lindex $received 2]
  if {[lindex $received 0] != $tmb_sync} {
    tmb_fail "response starts with [format 0x%08x [lindex $received 0]]"
  }
  if {(($reply >> 24) & 0xff) != ($opcode | 0x80)} {
    tmb_fail "response opcode [format 0x%02x [expr {($reply >> 24) & 0xff}]]"
  }
  if {(($reply >> 7) & 0xff) != $seq} {
    tmb_fail "response seq [expr {($reply >> 7) & 0xff}], expected $seq"
  }
  if {($reply & 0xf) != 0} {
    tmb_fail "response status [expr {$reply & 0xf}]"
  }
  if {(($reply >> 15) & 0x1ff) != $length} {
    tmb_fail "response length [expr {($reply >> 15) & 0x1ff}], expected $length"
  }
  set crc [tmb_crc32 [lrange $received 1 end-1]]
  if {$crc != [lindex $received end]} {
    tmb_fail "response CRC [format 0x%08x [lindex $received end]], expected [format 0x%08x $crc]"
  }
  echo "tmb exchange ok"
}
