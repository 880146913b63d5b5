// Pcap reader and writer for Ethernet frames without FCS (link type 1).
//
// CALLS (import crs_pcap_pkg::*)
//   int  pcap_create(string path)             write handle, 0 when the file cannot be opened
//   void pcap_put(int fd, byte unsigned frame[$], longint unsigned time_ns)
//   int  pcap_open(string path)               read handle, 0 when missing or not an Ethernet pcap
//   int  pcap_get(int fd, output byte unsigned frame[$], output longint unsigned time_ns)
//                                             1 frame read, 0 end of file, -1 damaged record
//   int  pcap_load(string path, output crs_frame_q_t frames[$], output longint unsigned times[$])
//                                             frame count, -1 when missing or damaged
//   void pcap_close(int fd)
//   string pcap_error                         reason of the last failure
package crs_pcap_pkg;

  typedef byte unsigned crs_frame_q_t[$];

  localparam int unsigned MAGIC_MICRO = 32'hA1B2C3D4;
  localparam int unsigned MAGIC_NANO = 32'hA1B23C4D;
  localparam int unsigned LINK_ETHERNET = 1;
  localparam int unsigned SNAP_LENGTH = 65535;

  // READ STATE PER HANDLE
  bit swapped[int];
  bit nanoseconds[int];
  string pcap_error;

  // LITTLE-ENDIAN WRITES
  function automatic void put_u16(int fd, shortint unsigned value);
    $fwrite(fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  function automatic void put_u32(int fd, int unsigned value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function automatic int pcap_create(string path);
    int fd;
    fd = $fopen(path, "wb");
    if (fd == 0) begin
      pcap_error = {"cannot create ", path};
      return 0;
    end
    put_u32(fd, MAGIC_NANO);
    put_u16(fd, 2);
    put_u16(fd, 4);
    put_u32(fd, 0);
    put_u32(fd, 0);
    put_u32(fd, SNAP_LENGTH);
    put_u32(fd, LINK_ETHERNET);
    return fd;
  endfunction

  function automatic void pcap_put(int fd, byte unsigned frame[$], longint unsigned time_ns);
    int unsigned seconds;
    int unsigned fraction;
    seconds  = int'(time_ns / 64'd1000000000);
    fraction = int'(time_ns % 64'd1000000000);
    put_u32(fd, seconds);
    put_u32(fd, fraction);
    put_u32(fd, frame.size());
    put_u32(fd, frame.size());
    foreach (frame[i]) $fwrite(fd, "%c", frame[i]);
  endfunction

  // READS
  function automatic bit get_u32(int fd, output int unsigned value);
    int character;
    value = 0;
    for (int i = 0; i < 4; i++) begin
      character = $fgetc(fd);
      if (character < 0) return 0;
      if (swapped[fd]) value = {value[23:0], character[7:0]};
      else value = value | (int'(character[7:0]) << (8 * i));
    end
    return 1;
  endfunction

  function automatic int pcap_open(string path);
    int fd;
    int unsigned magic;
    int unsigned word;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      pcap_error = {"cannot open ", path};
      return 0;
    end

    // Magic is read little-endian first, so a big-endian file shows up byte-swapped.
    swapped[fd] = 0;
    if (!get_u32(fd, magic)) begin
      pcap_error = {path, ": no pcap header"};
      $fclose(fd);
      return 0;
    end
    if (magic == MAGIC_MICRO || magic == MAGIC_NANO) begin
      swapped[fd] = 0;
    end else if ({magic[7:0], magic[15:8], magic[23:16], magic[31:24]} inside
                 {MAGIC_MICRO, MAGIC_NANO})
    begin
      swapped[fd] = 1;
      magic = {magic[7:0], magic[15:8], magic[23:16], magic[31:24]};
    end else begin
      pcap_error = $sformatf("%s: bad magic %08h", path, magic);
      $fclose(fd);
      return 0;
    end
    nanoseconds[fd] = magic == MAGIC_NANO;

    // version, zone, sigfigs, snaplen, link type
    for (int i = 0; i < 5; i++) begin
      if (!get_u32(fd, word)) begin
        pcap_error = {path, ": short pcap header"};
        $fclose(fd);
        return 0;
      end
    end
    if (word != LINK_ETHERNET) begin
      pcap_error = $sformatf("%s: link type %0d is not Ethernet", path, word);
      $fclose(fd);
      return 0;
    end
    return fd;
  endfunction

  function automatic int pcap_get(int fd, output byte unsigned frame[$],
                                  output longint unsigned time_ns);
    int unsigned seconds;
    int unsigned fraction;
    int unsigned captured;
    int unsigned original;
    int character;
    frame.delete();
    time_ns   = 0;

    character = $fgetc(fd);
    if (character < 0) return 0;
    if ($ungetc(character, fd) != 0) begin
      pcap_error = "ungetc failed";
      return -1;
    end

    if (!get_u32(
            fd, seconds
        ) || !get_u32(
            fd, fraction
        ) || !get_u32(
            fd, captured
        ) || !get_u32(
            fd, original
        )) begin
      pcap_error = "truncated record header";
      return -1;
    end
    if (captured != original || captured > SNAP_LENGTH) begin
      pcap_error = $sformatf("record of %0d bytes captured out of %0d", captured, original);
      return -1;
    end
    for (int unsigned i = 0; i < captured; i++) begin
      character = $fgetc(fd);
      if (character < 0) begin
        pcap_error = "truncated record";
        return -1;
      end
      frame.push_back(character[7:0]);
    end
    time_ns = longint'(seconds) * 64'd1000000000 +
        (nanoseconds[fd] ? longint'(fraction) : longint'(fraction) * 64'd1000);
    return 1;
  endfunction

  function automatic void pcap_close(int fd);
    if (fd == 0) return;
    $fclose(fd);
    if (swapped.exists(fd)) swapped.delete(fd);
    if (nanoseconds.exists(fd)) nanoseconds.delete(fd);
  endfunction

  function automatic int pcap_load(string path, output crs_frame_q_t frames[$],
                                   output longint unsigned times[$]);
    int fd;
    int status;
    byte unsigned frame[$];
    longint unsigned time_ns;
    frames.delete();
    times.delete();
    fd = pcap_open(path);
    if (fd == 0) return -1;
    forever begin
      status = pcap_get(fd, frame, time_ns);
      if (status <= 0) break;
      frames.push_back(frame);
      times.push_back(time_ns);
    end
    pcap_close(fd);
    if (status < 0) begin
      pcap_error = {path, ": ", pcap_error};
      return -1;
    end
    return frames.size();
  endfunction

endpackage
